// DRAM write errors against the B of their burst
#include "a_common.h"

using namespace sme_tb;
using namespace a_tests;

namespace {

constexpr uint64_t kBurstBase = 0x0005000000;
constexpr uint64_t kOtherBase = 0x0005010000;

struct ErrorBack {
  uint64_t line = 0;
  uint64_t cycle = 0;
};

// Records every error response on the master port B channel, beside the scoreboard's own hook
std::shared_ptr<std::vector<ErrorBack>> watch_write_errors(Tb& tb) {
  auto seen = std::make_shared<std::vector<ErrorBack>>();
  auto previous = tb.dram.on_b;
  tb.dram.on_b = [previous, seen](uint64_t addr, uint16_t id, uint8_t resp, uint64_t cycle) {
    if (previous) previous(addr, id, resp, cycle);
    if (resp != RESP_OKAY) seen->push_back({line_of(addr), cycle});
  };
  return seen;
}

uint64_t error_cycle(Tb& tb, const std::vector<ErrorBack>& seen, uint64_t line) {
  for (const ErrorBack& error : seen)
    if (error.line == line) return error.cycle;
  tb.fail("no error response came back for the write of line 0x%010llx", (unsigned long long)line);
}

unsigned wrerr_entries(const sme_ref::Model& model, uint64_t line, unsigned keyid) {
  unsigned count = 0;
  for (auto& entry : model.log_expected())
    if (entry.log_class == sme_ref::LogClass::DramWrErr && entry.addr == line && entry.keyid == keyid) count++;
  return count;
}

void write_error_timing(Tb& tb, uint8_t keyid, uint8_t mode) {
  sme_ref::Model model(tb.num_keys());
  Scoreboard score(tb, model);
  if (mode == MODE_XTS)
    tb.program_key(keyid, MODE_XTS, random_key(tb), random_key(tb));
  else
    tb.program_key(keyid, MODE_BYPASS, random_key(tb));
  std::shared_ptr<std::vector<ErrorBack>> errors = watch_write_errors(tb);

  // B seen before the error: stays OKAY, still one log entry
  tb.dram.config.write_lat_min = 200;
  tb.dram.config.write_lat_max = 200;
  uint64_t late_line = kBurstBase + 4 * 64;
  score.set_write_fault(late_line, true);
  BurstPtr late = tb.cache.write(1, kBurstBase, 7, keyid, random_lines(tb, 8));
  tb.drain();
  score.set_write_fault(late_line, false);
  uint64_t late_error = error_cycle(tb, *errors, late_line);
  tb.check(late->b_offer_cycle < late_error,
           "stimulus: B of the first burst offered at cycle %llu, not before its write error at cycle %llu",
           (unsigned long long)late->b_offer_cycle, (unsigned long long)late_error);
  tb.check(late->bresp == RESP_OKAY, "burst at 0x%010llx: B offered at cycle %llu before the write error at %llu came "
           "back with %u, expected OKAY",
           (unsigned long long)late->addr, (unsigned long long)late->b_offer_cycle, (unsigned long long)late_error,
           late->bresp);
  tb.check(wrerr_entries(model, late_line, keyid) == 1, "model owes %u DRAM_WRERR entries at 0x%010llx, expected one",
           wrerr_entries(model, late_line, keyid), (unsigned long long)late_line);
  score.check_log();

  // error back long before the B: 32 lines, the controller answers line 0 at once and then takes
  // W beats in about 30 % of cycles, so the B waits for the last lines
  errors->clear();
  tb.dram.config.write_lat_min = 1;
  tb.dram.config.write_lat_max = 1;
  tb.dram.config.w_stall = 0.7;
  score.set_write_fault(kBurstBase, true);
  BurstPtr early = tb.cache.write(1, kBurstBase, 31, keyid, random_lines(tb, 32));
  BurstPtr other = tb.cache.write(2, kOtherBase, 15, keyid, random_lines(tb, 16));
  BurstPtr behind = tb.cache.write(1, kOtherBase + 0x1000, 3, keyid, random_lines(tb, 4));
  tb.drain();
  score.set_write_fault(kBurstBase, false);
  tb.dram.config.w_stall = 0.0;

  uint64_t early_error = error_cycle(tb, *errors, kBurstBase);
  tb.note("write error back at cycle %llu, B offered at cycle %llu with %s", (unsigned long long)early_error,
          (unsigned long long)early->b_offer_cycle, early->bresp == RESP_OKAY ? "OKAY" : "SLVERR");
  tb.check(early_error + sme_ref::kWriteErrorMargin <= early->b_offer_cycle,
           "stimulus: write error back at cycle %llu, B offered at cycle %llu, less than %llu cycles later",
           (unsigned long long)early_error, (unsigned long long)early->b_offer_cycle,
           (unsigned long long)sme_ref::kWriteErrorMargin);
  tb.check(early->bresp == RESP_SLVERR, "burst at 0x%010llx: write error back at cycle %llu, B offered at cycle %llu "
           "with %u, expected SLVERR",
           (unsigned long long)early->addr, (unsigned long long)early_error, (unsigned long long)early->b_offer_cycle,
           early->bresp);
  tb.check(other->bresp == RESP_OKAY && behind->bresp == RESP_OKAY,
           "bursts without a write error answered %u (ID 2) and %u (ID 1 behind the failed one), expected OKAY",
           other->bresp, behind->bresp);
  tb.check(wrerr_entries(model, kBurstBase, keyid) == 1, "model owes %u DRAM_WRERR entries at 0x%010llx, expected one",
           wrerr_entries(model, kBurstBase, keyid), (unsigned long long)kBurstBase);

  score.finish();
  score.check_log();
}

}  // namespace

SME_TEST(a_dram_wrerr_before_b, 1, 2) { write_error_timing(tb, 1, MODE_BYPASS); }
SME_TEST(a_dram_wrerr_before_b_xts, 1, 2) { write_error_timing(tb, 2, MODE_XTS); }
