// Bring-up: a few bypass bursts and the ID register
#include "sme_tb.h"
#include "sme_tb_score.h"

using namespace sme_tb;

SME_TEST(a_smoke, 1) {
  sme_ref::Model model(tb.num_keys());
  Scoreboard score(tb, model);

  score.read_reg(REG_ID);
  score.program_key(1, MODE_BYPASS, {});

  for (int n = 0; n < 4; ++n) {
    std::vector<Line> data;
    for (int k = 0; k < 4; ++k) data.push_back(tb.random_line());
    tb.cache.write(n, 0x1000 + n * 0x100, 3, 1, data);
  }
  tb.drain();
  for (int n = 0; n < 4; ++n) tb.cache.read(n, 0x1000 + n * 0x100, 3, 1);
  tb.cache.read(7, 0x2000, 1, 2);
  score.finish();
  tb.check(score.beats_checked() == 18, "%llu beats checked", (unsigned long long)score.beats_checked());
}
