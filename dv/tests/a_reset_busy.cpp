// Reset while a key command or an APB access is open
#include "a_common.h"

using namespace sme_tb;
using namespace a_tests;

namespace {

constexpr uint64_t kPlain = 0x700000;

void setup_keys(Tb& tb) {
  tb.program_key(1, MODE_BYPASS, random_key(tb));
  tb.program_key(2, MODE_XTS, random_key(tb), random_key(tb));
}

// After a reset every key ID is off, so both bursts are refused, and the registers hold
// their reset values
void check_after_reset(Tb& tb, Scoreboard& score) {
  tb.wait_running();
  BurstPtr read = tb.cache.read(3, kPlain, 3, 2);
  BurstPtr write = tb.cache.write(4, kPlain + 0x400, 1, 1, random_lines(tb, 2));
  for (uint16_t addr : {REG_STATUS, REG_CTRL, REG_REGION_CTRL, REG_LOG_STATUS, REG_IRQ_STATUS}) score.read_reg(addr);
  tb.drain();
  tb.check(read->done && write->done, "bursts after the reset did not finish");
}

}  // namespace

// A COMMIT that waits for reads of its key ID, and a register access in its setup cycle, each
// cut by a reset; the engine comes back with every key ID off and serves traffic again
SME_TEST(a_reset_busy, 1, 2) {
  sme_ref::Model model(tb.num_keys());
  Scoreboard score(tb, model);
  tb.dram.config.read_lat_min = 100;
  tb.dram.config.read_lat_max = 100;

  for (int round = 0; round < 4; ++round) {
    setup_keys(tb);
    score.write_reg(REG_IRQ_ENABLE, 3);

    // Commit of key ID 2 held behind its own reads
    for (int n = 0; n < 4; ++n) tb.cache.read(uint16_t(n), kPlain + n * 0x1000, 15, 2);
    tb.tick(int(tb.rand(5, 20)));
    tb.keys.issue(KCMD_LOAD_DATA, 0, 0, random_key(tb));
    tb.keys.issue(KCMD_LOAD_TWEAK, 0, 0, random_key(tb));
    KeyCommandPtr commit = tb.keys.issue(KCMD_COMMIT, 2, MODE_XTS);
    tb.tick(int(tb.rand(10, 30)));
    tb.check(!commit->done, "COMMIT of key ID 2 answered while its reads were pending");

    // Odd rounds also have a register write in its setup cycle
    if (round % 2) {
      tb.apb.queue({true, REG_IRQ_ENABLE, 0, 0xF, nullptr});
      tb.tick(1);
      tb.check(tb.apb.busy(), "register write finished before the reset");
    }
    tb.reset(int(tb.rand(1, 10)));
    check_after_reset(tb, score);
  }

  // A register access cut alone, then a key command alone
  setup_keys(tb);
  tb.apb.queue({false, REG_STATUS, 0, 0, nullptr});
  tb.tick(1);
  tb.reset(2);
  check_after_reset(tb, score);

  setup_keys(tb);
  tb.keys.issue(KCMD_LOAD_DATA, 0, 0, random_key(tb));
  tb.reset(2);
  check_after_reset(tb, score);

  setup_keys(tb);
  Traffic traffic(tb);
  traffic.keyids = {1, 2};
  traffic.base = kPlain;
  traffic.pages = 4;
  traffic.max_len = 15;
  traffic.run(40, 16);
  score.finish();
  score.check_log();
}
