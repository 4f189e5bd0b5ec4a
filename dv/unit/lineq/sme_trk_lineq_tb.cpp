// Unit testbench of sme_trk_lineq at the size of the tracker's DRAM write queue
#include "Vsme_trk_lineq.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <random>
#include <string>

namespace {

constexpr int kDepth = 32;
constexpr int kWidth = 583;
constexpr int kWords = (kWidth + 31) / 32;
constexpr uint32_t kTopMask = (1u << (kWidth % 32)) - 1;

using Line = std::array<uint32_t, kWords>;

int passed = 0;
int failed = 0;

void check(bool ok, const char* what, unsigned seed, uint64_t cycle) {
  if (ok) {
    passed++;
    return;
  }
  failed++;
  if (failed <= 20) {
    std::printf("FAIL %s (seed %u, cycle %llu)\n", what, seed, (unsigned long long)cycle);
  }
}

class Bench {
 public:
  Bench(unsigned seed, int cycles) : seed_(seed), cycles_(cycles), rng_(seed), dut_(new Vsme_trk_lineq) {}
  ~Bench() {
#if VM_COVERAGE
    Verilated::threadContextp()->coveragep()->write();
#endif
    dut_->final();
    delete dut_;
  }

  void run() {
    reset();

    // Two lines, then the head held for five clocks, as under a W stall
    Line first{};
    Line second{};
    first[0] = 0xa5a50001;
    first[1] = 0xa5a50001;
    second[0] = 0xa5a50002;
    second[1] = 0xa5a50002;
    step(true, first, false);
    step(true, second, false);
    for (int i = 0; i < 5; i++) step(false, {}, false);
    step(false, {}, true);
    for (int i = 0; i < 5; i++) step(false, {}, false);
    step(false, {}, true);
    for (int i = 0; i < 4; i++) step(false, {}, false);
    check(queue_.empty() && !dut_->head_valid, "queue empty after the directed lines", seed_, cycle_);

    // Fill, then hold the full queue
    while (queue_.size() < kDepth) step(true, random_line(), false);
    for (int i = 0; i < 12; i++) step(false, {}, false);

    // Random phases of push and pop rates, with long pop stalls as under back-pressure
    while (cycle_ < uint64_t(cycles_)) {
      int push_rate = int(rng_() % 101);
      int pop_rate = int(rng_() % 101);
      int length = 20 + int(rng_() % 200);
      for (int i = 0; i < length; i++) {
        int stall = 0;
        if (rng_() % 40 == 0) stall = 1 + int(rng_() % 20);
        for (int s = 0; s < stall; s++) step(percent(push_rate), random_line(), false);
        step(percent(push_rate), random_line(), percent(pop_rate));
      }
    }

    // Drain
    for (int i = 0; i < 4 * kDepth && !queue_.empty(); i++) step(false, {}, true);
    for (int i = 0; i < 4; i++) step(false, {}, false);
    check(queue_.empty() && !dut_->head_valid && dut_->count == 0, "queue drained", seed_, cycle_);
    check(pops_ > uint64_t(cycles_) / 8, "enough lines popped", seed_, cycle_);
  }

 private:
  bool percent(int rate) { return int(rng_() % 100) < rate; }

  Line random_line() {
    Line line{};
    for (auto& word : line) word = uint32_t(rng_());
    line[kWords - 1] &= kTopMask;
    return line;
  }

  Line head() const {
    Line line{};
    for (int w = 0; w < kWords; w++) line[w] = dut_->head_data[w];
    line[kWords - 1] &= kTopMask;
    return line;
  }

  void tick() {
    dut_->clk = 0;
    dut_->eval();
    dut_->clk = 1;
    dut_->eval();
    cycle_++;
  }

  void reset() {
    dut_->rst_n = 0;
    dut_->push = 0;
    dut_->pop = 0;
    for (int i = 0; i < 4; i++) tick();
    dut_->rst_n = 1;
    tick();
  }

  // One clock. A push into a full queue goes only with a pop, so the caller's wish to
  // push is dropped then. A pop is asked only while the head is valid.
  void step(bool push, const Line& data, bool pop) {
    dut_->clk = 0;
    dut_->eval();

    bool head_valid = dut_->head_valid;
    check(dut_->count == queue_.size(), "count matches the lines pushed and not popped", seed_, cycle_);

    // The queue's head is visible two clocks after its push
    if (!queue_.empty() && cycle_ >= pushed_at_.front() + 2) {
      check(head_valid, "head valid two clocks after its push", seed_, cycle_);
    }
    if (head_valid) {
      bool known = !queue_.empty();
      check(known, "no head without a line pushed", seed_, cycle_);
      if (known) check(head() == queue_.front(), "head data equals the oldest line pushed", seed_, cycle_);
    }

    pop = pop && head_valid;
    if (push && queue_.size() >= kDepth && !pop) push = false;

    dut_->push = push;
    dut_->pop = pop;
    for (int w = 0; w < kWords; w++) dut_->push_data[w] = data[w];
    tick();

    if (pop && !queue_.empty()) {
      queue_.pop_front();
      pushed_at_.pop_front();
      pops_++;
    }
    if (push) {
      queue_.push_back(data);
      pushed_at_.push_back(cycle_ - 1);
    }
  }

  unsigned seed_;
  int cycles_;
  std::mt19937_64 rng_;
  Vsme_trk_lineq* dut_;
  std::deque<Line> queue_;
  std::deque<uint64_t> pushed_at_;
  uint64_t cycle_ = 0;
  uint64_t pops_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  unsigned seed = 1;
  int cycles = 20000;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) seed = std::stoul(arg.substr(6));
    if (arg.rfind("+cycles=", 0) == 0) cycles = std::stoi(arg.substr(8));
  }
  {
    Bench bench(seed, cycles);
    bench.run();
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 && passed > 0 ? 0 : 1;
}
