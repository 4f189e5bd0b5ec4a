// Reset in the middle of traffic, and requests in the first cycle after reset
#include "a_common.h"

using namespace sme_tb;
using namespace a_tests;

namespace {

constexpr uint64_t kPlain = 0x500000;

void setup_keys(Tb& tb) {
  tb.program_key(1, MODE_BYPASS, random_key(tb));
  tb.program_key(2, MODE_XTS, random_key(tb), random_key(tb));
}

// Requests queued during reset, so they are presented from the first cycle after it
struct FirstCycle {
  BurstPtr read_off;
  BurstPtr write_off;
  KeyCommandPtr load;
  bool apb_done = false;
  ApbResult apb;
};

FirstCycle queue_first_cycle(Tb& tb) {
  FirstCycle first;
  first.read_off = tb.cache.read(0x7, kPlain, 3, 1);
  first.write_off = tb.cache.write(0x8, kPlain + 0x100, 1, 2, random_lines(tb, 2));
  first.load = tb.keys.issue(KCMD_LOAD_DATA, 0, 0, random_key(tb));
  return first;
}

}  // namespace

// Resets at random points of random traffic; after each, requests in the first cycle
SME_TEST(a_reset_traffic, 1, 2, 3) {
  sme_ref::Model model(tb.num_keys());
  Scoreboard score(tb, model);

  Traffic traffic(tb);
  traffic.keyids = {1, 2};
  traffic.base = kPlain;
  traffic.pages = 4;
  traffic.max_len = 31;
  traffic.partial_share = 0.3;

  for (int round = 0; round < 5; ++round) {
    setup_keys(tb);
    noisy_ports(tb, 0.2);

    uint64_t stop = tb.cycle() + tb.rand(50, 3000);
    while (tb.cycle() < stop) {
      while (tb.cache.pending() < 16) traffic.issue();
      tb.tick();
    }

    // Reset of 1 to 20 cycles with traffic in flight
    uint64_t dram_reads = tb.dram.stats().reads;
    tb.assert_reset();
    tb.tick(int(tb.rand(1, 20)));
    FirstCycle first = queue_first_cycle(tb);
    tb.apb.queue({false, REG_STATUS, 0, 0, [&](const ApbResult& r) {
                    first.apb = r;
                    first.apb_done = true;
                  }});
    tb.release_reset();
    tb.wait_running();
    tb.drain();

    // Key IDs are off after reset, so both bursts are refused without a DRAM access
    tb.check(first.read_off->done && first.write_off->done, "first-cycle bursts did not finish");
    tb.check(first.load->done && first.load->status == KSTAT_OK,
             "first-cycle LOAD_DATA status %u", first.load->status);
    tb.check(first.apb_done && !first.apb.slverr && (first.apb.data & 1),
             "SME_STATUS read queued during reset: 0x%08x slverr %d, completed %lld cycles "
             "after the first ready",
             first.apb.data, first.apb.slverr, (long long)(first.apb.cycle - tb.run_cycle()));
    tb.check(tb.dram.stats().reads == dram_reads,
             "DRAM reads after reset for refused bursts or a stale transfer");
    tb.note("round %d: run %llu cycles after reset, first AR accepted at +%lld, first AW at +%lld",
            round, (unsigned long long)(tb.run_cycle() - tb.release_cycle()),
            (long long)(first.read_off->addr_cycle - tb.run_cycle()),
            (long long)(first.write_off->addr_cycle - tb.run_cycle()));
  }

  setup_keys(tb);
  traffic.run(100, 16);
  score.finish();
  score.check_log();
}

// The first cycle after reset: key command, register access and bursts of a programmed key
SME_TEST(a_reset_first_cycle, 1, 2) {
  sme_ref::Model model(tb.num_keys());
  Scoreboard score(tb, model);
  setup_keys(tb);
  tb.cache.write(0, kPlain, 15, 1, random_lines(tb, 16));
  score.finish();

  // Reset of one cycle, requests already waiting
  tb.assert_reset();
  tb.tick(1);
  sme_ref::Key key = random_key(tb);
  KeyCommandPtr load = tb.keys.issue(KCMD_LOAD_DATA, 0, 0, key);
  KeyCommandPtr commit = tb.keys.issue(KCMD_COMMIT, 1, MODE_BYPASS);
  BurstPtr read = tb.cache.read(3, kPlain, 15, 1);
  bool id_done = false;
  ApbResult id;
  tb.apb.queue({false, REG_ID, 0, 0, [&](const ApbResult& r) {
                  id = r;
                  id_done = true;
                }});
  tb.release_reset();
  tb.wait_running();
  tb.drain();
  tb.check(id_done && id.data == kSmeId && !id.slverr, "SME_ID read 0x%08x in the first cycle",
           id.data);
  tb.check(load->status == KSTAT_OK && commit->status == KSTAT_OK,
           "first-cycle key commands: %u %u", load->status, commit->status);

  // The read came before or after the commit; the scoreboard has judged it by its AR
  tb.check(read->done, "first-cycle read did not finish");
  tb.cache.read(4, kPlain, 15, 1);
  tb.cache.write(5, kPlain + 0x400, 3, 1, random_lines(tb, 4));
  score.finish();

  // Reset while the engine is idle, then traffic at once
  tb.reset(3);
  tb.cache.read(6, kPlain, 0, 0);
  tb.wait_running();
  tb.drain();
  setup_keys(tb);
  tb.cache.read(7, kPlain, 15, 1);
  score.finish();
}
