// Key port commands, their statuses and what they leave in the key table
#include "b_common.h"

using namespace sme_tb;
using namespace b_tests;

namespace {

// A few lines of traffic on one key ID, checked by the model whatever its mode
void touch(Bench& bench, unsigned keyid, uint64_t addr) {
  Tb& tb = bench.tb;
  write_lines(tb, static_cast<uint16_t>(keyid), addr, 2, keyid);
  write_lines(tb, static_cast<uint16_t>(keyid), addr + 0x80, 1, keyid, BURST_INCR, {partial_strobes(tb)});
  read_lines(tb, static_cast<uint16_t>(0x100 + keyid), addr, 3, keyid);
  tb.drain();
}

uint8_t command(Bench& bench, uint8_t cmd, unsigned keyid = 0, uint8_t mode = 0, uint64_t key_seed = 0) {
  return bench.score.key_cmd(cmd, static_cast<uint8_t>(keyid), mode, make_key(key_seed));
}

}  // namespace

SME_TEST(b_key_status, 1) {
  Bench bench(tb);
  tb.set_watchdog(tb.cycle() + 400000);
  unsigned num_keys = static_cast<unsigned>(tb.num_keys());

  // unknown codes
  for (uint8_t cmd : {0, 6, 7}) command(bench, cmd, 3, MODE_XTS, 1);

  // staging rules for XTS
  command(bench, KCMD_COMMIT, 3, MODE_XTS);
  command(bench, KCMD_LOAD_DATA, 0, 0, 10);
  command(bench, KCMD_COMMIT, 3, MODE_XTS);
  command(bench, KCMD_LOAD_TWEAK, 0, 0, 11);
  command(bench, KCMD_COMMIT, 3, MODE_XTS);
  command(bench, KCMD_LOAD_DATA, 0, 0, 12);
  command(bench, KCMD_LOAD_TWEAK, 0, 0, 13);
  command(bench, KCMD_COMMIT, 3, MODE_OFF);
  command(bench, KCMD_COMMIT, 3, MODE_XTS);
  touch(bench, 3, 0x10000);

  // a good commit, with the last load of each half winning
  command(bench, KCMD_LOAD_DATA, 77, 3, 20);
  command(bench, KCMD_LOAD_DATA, 5, 1, 21);
  command(bench, KCMD_LOAD_TWEAK, 127, 2, 22);
  command(bench, KCMD_COMMIT, 3, MODE_XTS);
  touch(bench, 3, 0x10000);
  command(bench, KCMD_COMMIT, 3, MODE_XTS);
  touch(bench, 3, 0x10000);

  // key ID out of range, when the build has fewer than 128
  if (num_keys < 128) {
    command(bench, KCMD_LOAD_DATA, 0, 0, 30);
    command(bench, KCMD_LOAD_TWEAK, 0, 0, 31);
    command(bench, KCMD_COMMIT, num_keys, MODE_XTS);
    command(bench, KCMD_COMMIT, 3, MODE_XTS);
    command(bench, KCMD_ZEROIZE, num_keys);
    command(bench, KCMD_ZEROIZE, 127);
    touch(bench, num_keys, 0x11000);
  }

  // GCM without a region build, and the internal key
  command(bench, KCMD_COMMIT, 4, MODE_GCM);
  command(bench, KCMD_LOAD_DATA, 0, 0, 40);
  command(bench, KCMD_COMMIT, 4, MODE_GCM);
  command(bench, KCMD_LOAD_TWEAK, 0, 0, 41);
  command(bench, KCMD_COMMIT, 4, MODE_GCM);
  command(bench, KCMD_COMMIT_INTERNAL, 9, 2);
  command(bench, KCMD_LOAD_TWEAK, 0, 0, 42);
  command(bench, KCMD_COMMIT_INTERNAL);
  command(bench, KCMD_LOAD_DATA, 0, 0, 43);
  command(bench, KCMD_COMMIT_INTERNAL, 100, 1);
  command(bench, KCMD_COMMIT, 3, MODE_XTS);
  touch(bench, 4, 0x12000);

  // bypass needs no key, and a refused commit leaves the old key in place
  command(bench, KCMD_COMMIT, 5, MODE_BYPASS);
  touch(bench, 5, 0x13000);
  command(bench, KCMD_LOAD_DATA, 0, 0, 50);
  command(bench, KCMD_COMMIT, 3, MODE_XTS);
  touch(bench, 3, 0x10000);

  // zeroize, then use of the zeroized key ID
  command(bench, KCMD_ZEROIZE, 3, MODE_XTS);
  touch(bench, 3, 0x10000);
  command(bench, KCMD_ZEROIZE, 3);
  command(bench, KCMD_ZEROIZE, 0);
  command(bench, KCMD_LOAD_DATA, 0, 0, 60);
  command(bench, KCMD_LOAD_TWEAK, 0, 0, 61);
  command(bench, KCMD_COMMIT, 3, MODE_XTS);
  touch(bench, 3, 0x10000);

  // every mode on the top key ID
  unsigned top = num_keys - 1;
  command(bench, KCMD_LOAD_DATA, 0, 0, 70);
  command(bench, KCMD_LOAD_TWEAK, 0, 0, 71);
  command(bench, KCMD_COMMIT, top, MODE_XTS);
  touch(bench, top, 0x14000);
  command(bench, KCMD_COMMIT, top, MODE_BYPASS);
  touch(bench, top, 0x14000);
  command(bench, KCMD_LOAD_DATA, 0, 0, 72);
  command(bench, KCMD_LOAD_TWEAK, 0, 0, 72);
  command(bench, KCMD_COMMIT, top, MODE_XTS);
  touch(bench, top, 0x14000);

  finish(bench);
}

// COMMIT that breaks more than one rule
SME_TEST(b_key_precedence, 1) {
  Bench bench(tb);
  tb.set_watchdog(tb.cycle() + 200000);
  unsigned num_keys = static_cast<unsigned>(tb.num_keys());

  command(bench, KCMD_COMMIT, 3, MODE_OFF);
  command(bench, KCMD_COMMIT, 3, MODE_GCM);
  command(bench, KCMD_LOAD_TWEAK, 0, 0, 1);
  command(bench, KCMD_COMMIT, 3, MODE_GCM);
  if (num_keys < 128) {
    command(bench, KCMD_COMMIT, num_keys, MODE_XTS);
    command(bench, KCMD_COMMIT, num_keys, MODE_GCM);
    command(bench, KCMD_LOAD_DATA, 0, 0, 2);
    command(bench, KCMD_COMMIT, num_keys, MODE_GCM);
    command(bench, KCMD_LOAD_DATA, 0, 0, 3);
    command(bench, KCMD_COMMIT, 127, MODE_OFF);
  }
  touch(bench, 3, 0x15000);
  finish(bench);
}

// Random commands, each status predicted by the model, with traffic on the same key IDs
SME_TEST(b_key_random, 1, 2, 3, 4) {
  Bench bench(tb);
  tb.set_watchdog(tb.cycle() + 1500000);
  noisy_ports(tb, 0.1);
  unsigned num_keys = static_cast<unsigned>(tb.num_keys());
  std::vector<unsigned> ids = {0, 1, 2, num_keys - 1, num_keys / 2};
  std::vector<KeyCommandPtr> commands;

  for (int step = 0; step < 400; step++) {
    uint8_t cmd;
    switch (tb.rand(0, 9)) {
      case 0:
        cmd = static_cast<uint8_t>(tb.rand(0, 7));
        break;
      case 1:
      case 2:
        cmd = KCMD_LOAD_DATA;
        break;
      case 3:
      case 4:
        cmd = KCMD_LOAD_TWEAK;
        break;
      case 5:
        cmd = KCMD_ZEROIZE;
        break;
      case 6:
        cmd = KCMD_COMMIT_INTERNAL;
        break;
      default:
        cmd = KCMD_COMMIT;
    }
    unsigned keyid = tb.chance(0.1) ? static_cast<unsigned>(tb.rand(0, 127)) : ids[tb.rand(0, ids.size() - 1)];
    uint8_t mode = static_cast<uint8_t>(tb.chance(0.8) ? tb.rand(1, 2) : tb.rand(0, 3));
    commands.push_back(tb.keys.issue(cmd, static_cast<uint8_t>(keyid), mode, make_key(tb.rand(0, 1u << 20))));

    // traffic of the same key IDs while the commands run
    for (int n = 0; n < 2; n++) {
      unsigned user = ids[tb.rand(0, ids.size() - 1)];
      uint64_t addr = 0x20000 + tb.rand(0, 63) * 64;
      int beats = static_cast<int>(tb.rand(1, 8));
      if ((addr & 0xFFF) + beats * 64 > 0x1000) beats = 1;
      uint16_t id = static_cast<uint16_t>(tb.rand(0, 7));
      if (tb.chance(0.5)) {
        std::vector<uint64_t> strobes;
        for (int k = 0; k < beats; k++) strobes.push_back(tb.chance(0.3) ? partial_strobes(tb) : kAllStrobes);
        write_lines(tb, id, addr, beats, user, BURST_INCR, strobes);
      } else {
        read_lines(tb, id, addr, beats, user);
      }
    }
    tb.run_until([&] { return tb.cache.pending() < 16; }, 20000, "traffic to drain below 16 bursts");
  }

  finish(bench, 600000);
  for (auto& cmd : commands) tb.check(cmd->done, "key command %u for key ID %u never responded", cmd->cmd, cmd->keyid);
}

// Every key ID starts unprogrammed, and key IDs past NUM_KEYS never work
SME_TEST(b_key_unprogrammed, 1) {
  Bench bench(tb);
  tb.set_watchdog(tb.cycle() + 600000);
  noisy_ports(tb, 0.1);

  for (unsigned keyid = 0; keyid < 128; keyid++) {
    uint16_t id = static_cast<uint16_t>(keyid);
    uint64_t addr = 0x40000 + keyid * 0x100;
    if (keyid % 2)
      write_lines(tb, id, addr, static_cast<int>(tb.rand(1, 4)), keyid);
    else
      read_lines(tb, id, addr, static_cast<int>(tb.rand(1, 4)), keyid);
  }
  tb.drain();

  // program some, zeroize some of those, then touch them all again
  unsigned num_keys = static_cast<unsigned>(tb.num_keys());
  for (unsigned keyid = 0; keyid < num_keys; keyid += 5) program(bench, keyid, keyid % 2 ? MODE_XTS : MODE_BYPASS, keyid);
  for (unsigned keyid = 0; keyid < num_keys; keyid += 10) bench.score.key_cmd(KCMD_ZEROIZE, static_cast<uint8_t>(keyid));
  for (unsigned keyid = 0; keyid < 128; keyid++) {
    uint16_t id = static_cast<uint16_t>(keyid);
    uint64_t addr = 0x40000 + keyid * 0x100;
    write_lines(tb, id, addr, 2, keyid);
    read_lines(tb, id, addr, 2, keyid);
  }
  finish(bench);
}
