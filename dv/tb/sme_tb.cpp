// Harness core: clock, reset, sampling and the blocking helpers
#include "sme_tb.h"

#include <cstdio>
#include <cstdlib>
#include <cstring>

#include "Vsme_top.h"
#include "sme_tb_cov.h"
#include "sme_tb_monitor.h"
#include "sme_tb_port.h"
#include "verilated.h"

#ifndef SME_TB_NUM_KEYS
#define SME_TB_NUM_KEYS 128
#endif
#ifndef SME_TB_NUM_TRK
#define SME_TB_NUM_TRK 128
#endif

namespace sme_tb {

std::string strf(const char* fmt, ...) {
  char buf[4096];
  va_list args;
  va_start(args, fmt);
  vsnprintf(buf, sizeof buf, fmt, args);
  va_end(args);
  return buf;
}

std::string hex_line(const Line& line) {
  // Byte 63 first, so the string reads like the 512-bit bus
  std::string out;
  char buf[3];
  for (int k = 63; k >= 0; --k) {
    snprintf(buf, sizeof buf, "%02x", line[k]);
    out += buf;
  }
  return out;
}

// Wide signal conversion

template <class Wide>
static Line wide_to_line(const Wide& wide) {
  Line line;
  for (int k = 0; k < 64; ++k) line[k] = uint8_t(wide[k / 4] >> (8 * (k % 4)));
  return line;
}

template <class Wide>
static void line_to_wide(const Line& line, Wide& wide) {
  for (int i = 0; i < 16; ++i)
    wide[i] = uint32_t(line[4 * i]) | uint32_t(line[4 * i + 1]) << 8 |
              uint32_t(line[4 * i + 2]) << 16 | uint32_t(line[4 * i + 3]) << 24;
}

void drive_line(const Line& line, VlWide<16>& wide) { line_to_wide(line, wide); }

void drive_key(const std::array<uint8_t, 32>& key, VlWide<8>& wide) {
  for (int i = 0; i < 8; ++i)
    wide[i] = uint32_t(key[4 * i]) | uint32_t(key[4 * i + 1]) << 8 |
              uint32_t(key[4 * i + 2]) << 16 | uint32_t(key[4 * i + 3]) << 24;
}

// Harness

static int saved_argc = 0;
static char** saved_argv = nullptr;

void set_args(int argc, char** argv) {
  saved_argc = argc;
  saved_argv = argv;
}

Tb::Tb(uint64_t seed, const std::string& test_name)
    : context_(new VerilatedContext),
      rng_(seed * 0x9E3779B97F4A7C15ull + 1),
      seed_(seed),
      test_name_(test_name) {
  if (saved_argc) context_->commandArgs(saved_argc, saved_argv);
  context_->randReset(2);
  context_->randSeed(int(seed & 0x7FFFFFFF) + 1);
  top_.reset(new Vsme_top(context_.get(), "top"));
  monitors_.reset(new Monitors(this));
  snap_.reset(new Snapshot);
  cache.attach(this);
  dram.attach(this);
  apb.tb_ = this;
  keys.tb_ = this;
  top_->clk = 0;
  top_->rst_n = 0;
  clear_outputs();
  top_->eval();
}

Tb::~Tb() {
  if (top_) top_->final();
}

int Tb::num_keys() const { return SME_TB_NUM_KEYS; }
int Tb::num_trk() const { return SME_TB_NUM_TRK; }

uint64_t Tb::rand(uint64_t lo, uint64_t hi) {
  if (hi <= lo) return lo;
  return lo + rng_() % (hi - lo + 1);
}

bool Tb::chance(double p) {
  if (p <= 0.0) return false;
  if (p >= 1.0) return true;
  return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p;
}

Line Tb::random_line() {
  Line line;
  for (auto& byte : line) byte = uint8_t(rng_());
  return line;
}

void Tb::clear_outputs() {
  Vsme_top& t = *top_;
  t.s_axi_awvalid = 0;
  t.s_axi_wvalid = 0;
  t.s_axi_bready = 0;
  t.s_axi_arvalid = 0;
  t.s_axi_rready = 0;
  t.m_axi_awready = 0;
  t.m_axi_wready = 0;
  t.m_axi_bvalid = 0;
  t.m_axi_arready = 0;
  t.m_axi_rvalid = 0;
  t.apb_psel = 0;
  t.apb_penable = 0;
  t.kp_valid = 0;
}

// W, R and B are named alike on both AXI ports apart from their prefix
#define SME_SAMPLE_DATA_CHANNELS(port, prefix)                                    \
  do {                                                                            \
    port.w.valid = t.prefix##_wvalid;                                             \
    port.w.ready = t.prefix##_wready;                                             \
    port.w.data = wide_to_line(t.prefix##_wdata);                                 \
    port.w.strb = t.prefix##_wstrb;                                               \
    port.w.last = t.prefix##_wlast;                                               \
    port.w.user = t.prefix##_wuser;                                               \
    port.r.valid = t.prefix##_rvalid;                                             \
    port.r.ready = t.prefix##_rready;                                             \
    port.r.id = t.prefix##_rid;                                                   \
    port.r.data = wide_to_line(t.prefix##_rdata);                                 \
    port.r.resp = t.prefix##_rresp;                                               \
    port.r.last = t.prefix##_rlast;                                               \
    port.r.user = t.prefix##_ruser;                                               \
    port.b = {bool(t.prefix##_bvalid), bool(t.prefix##_bready),                   \
              uint16_t(t.prefix##_bid), uint8_t(t.prefix##_bresp)};               \
  } while (0)

void Tb::sample(Snapshot& snap) {
  Vsme_top& t = *top_;
  snap.cycle = cycle_ + 1;
  snap.rst_n = t.rst_n;

  AxiPort& s = snap.s;
  s.ar = {bool(t.s_axi_arvalid), bool(t.s_axi_arready), uint16_t(t.s_axi_arid),
          uint64_t(t.s_axi_araddr), uint8_t(t.s_axi_arlen), uint8_t(t.s_axi_arsize),
          uint8_t(t.s_axi_arburst), uint8_t(t.s_axi_arlock), uint8_t(t.s_axi_aruser)};
  s.aw = {bool(t.s_axi_awvalid), bool(t.s_axi_awready), uint16_t(t.s_axi_awid),
          uint64_t(t.s_axi_awaddr), uint8_t(t.s_axi_awlen), uint8_t(t.s_axi_awsize),
          uint8_t(t.s_axi_awburst), uint8_t(t.s_axi_awlock), uint8_t(t.s_axi_awuser)};
  SME_SAMPLE_DATA_CHANNELS(s, s_axi);

  AxiPort& m = snap.m;
  m.ar = {bool(t.m_axi_arvalid), bool(t.m_axi_arready), uint16_t(t.m_axi_arid),
          uint64_t(t.m_axi_araddr), uint8_t(t.m_axi_arlen), uint8_t(t.m_axi_arsize),
          uint8_t(t.m_axi_arburst), 0, 0};
  m.aw = {bool(t.m_axi_awvalid), bool(t.m_axi_awready), uint16_t(t.m_axi_awid),
          uint64_t(t.m_axi_awaddr), uint8_t(t.m_axi_awlen), uint8_t(t.m_axi_awsize),
          uint8_t(t.m_axi_awburst), 0, 0};
  SME_SAMPLE_DATA_CHANNELS(m, m_axi);

  snap.paddr = t.apb_paddr;
  snap.psel = t.apb_psel;
  snap.penable = t.apb_penable;
  snap.pwrite = t.apb_pwrite;
  snap.pwdata = t.apb_pwdata;
  snap.pstrb = t.apb_pstrb;
  snap.pready = t.apb_pready;
  snap.prdata = t.apb_prdata;
  snap.pslverr = t.apb_pslverr;

  snap.kp_valid = t.kp_valid;
  snap.kp_ready = t.kp_ready;
  snap.kp_cmd = t.kp_cmd;
  snap.kp_keyid = t.kp_keyid;
  snap.kp_mode = t.kp_mode;
  for (int k = 0; k < 32; ++k) snap.kp_key[k] = uint8_t(t.kp_key[k / 4] >> (8 * (k % 4)));
  snap.kp_rsp_valid = t.kp_rsp_valid;
  snap.kp_rsp_status = t.kp_rsp_status;
  snap.irq = t.irq;
}

void Tb::tick(int cycles) {
  for (int n = 0; n < cycles; ++n) {
    if (cycle_ >= watchdog_) fail("watchdog: test still running at its cycle limit");

    // Settle and sample
    top_->clk = 0;
    top_->eval();
    Snapshot& snap = *snap_;
    sample(snap);
    // A synchronous reset takes effect at its first edge, so the outputs are judged after it
    monitors_->check(snap, in_reset_ && reset_edges_ > 0, in_reset_ && reset_edges_ == 0, running_);
    if (in_reset_) ++reset_edges_;

    // Rising edge
    top_->clk = 1;
    top_->eval();
    ++cycle_;
    context_->timeInc(1);

    bool activity = snap.s.any_fire() || snap.m.any_fire() || snap.apb_fire() ||
                    snap.kp_fire() || snap.kp_rsp_valid;
    if (activity) last_activity_ = cycle_;

    if (!in_reset_) {
      if (!running_ && (snap.m.r.ready || snap.m.b.ready || snap.s.ar.ready ||
                        snap.s.aw.ready || snap.s.w.ready || snap.kp_ready ||
                        (snap.psel && snap.pready))) {
        running_ = true;
        run_cycle_ = snap.cycle;
        last_activity_ = cycle_;
        if (run_cycle_ - reset_release_cycle_ > 512)
          fail_str(strf("engine ran %llu cycles after reset ended, above the limit of 512",
                    (unsigned long long)(run_cycle_ - reset_release_cycle_)));
      }
      cache.edge(snap);
      apb.edge(snap);
      keys.edge(snap);
      dram.edge(snap);
      for (auto& hook : on_cycle) hook(snap);
      if (FunctionalCoverage* coverage = functional_coverage()) coverage->sample(snap);
    }

    // Next cycle's inputs
    if (in_reset_) {
      clear_outputs();
      top_->rst_n = 0;
    } else {
      drive_inputs();
    }
    top_->eval();

    bool busy = cache.pending() || !dram.idle() || keys.busy() || apb.busy();
    if (running_ && busy && cycle_ - last_activity_ > hang_limit_)
      fail_str(strf("hang: no transfer on any port for %llu cycles with work pending "
                "(cache %zu bursts, DRAM %d reads %d writes, key port %s, APB %s)",
                (unsigned long long)hang_limit_, cache.pending(), dram.reads_outstanding(),
                dram.writes_outstanding(), keys.busy() ? "busy" : "idle",
                apb.busy() ? "busy" : "idle"));
  }
}

void Tb::run_until(const std::function<bool()>& pred, uint64_t limit, const std::string& what) {
  uint64_t start = cycle_;
  while (!pred()) {
    if (cycle_ - start >= limit)
      fail_str(strf("timeout after %llu cycles waiting for %s", (unsigned long long)limit,
                what.c_str()));
    tick();
  }
}

void Tb::drain(uint64_t limit) {
  // Writes are posted, so DRAM can still see one after the cache has its B. Wait until nothing
  // has moved for a while as well.
  auto idle = [this] { return !cache.pending() && dram.idle() && !keys.busy() && !apb.busy(); };
  uint64_t start = cycle_;
  uint64_t quiet = 0;
  while (quiet < 64) {
    if (cycle_ - start >= limit)
      fail_str(strf("timeout after %llu cycles waiting for the engine to drain",
                    (unsigned long long)limit));
    tick();
    quiet = idle() && last_activity_ < cycle_ ? quiet + 1 : 0;
  }
}

void Tb::assert_reset() {
  if (FunctionalCoverage* coverage = functional_coverage()) coverage->reset_case(*this);
  in_reset_ = true;
  reset_edges_ = 0;
  running_ = false;
  cache.drop_all();
  dram.drop_all();
  apb.drop_all();
  keys.drop_all();
  monitors_->reset();
  clear_outputs();
  top_->rst_n = 0;
  top_->eval();
  for (auto& hook : on_reset) hook();
}

void Tb::release_reset() {
  in_reset_ = false;
  reset_release_cycle_ = cycle_ + 1;
  drive_inputs();
  top_->eval();
}

// The controller model looks at WVALID, so it drives after the cache side has settled
void Tb::drive_inputs() {
  top_->rst_n = 1;
  cache.drive(*top_);
  apb.drive(*top_);
  keys.drive(*top_);
  top_->eval();
  dram.drive(*top_);
}

void Tb::reset(int cycles) {
  assert_reset();
  tick(cycles);
  release_reset();
}

void Tb::wait_running() {
  run_until([this] { return running_; }, 600, "the engine to run after reset");
}

// Blocking helpers

ApbResult Tb::apb_read(uint16_t addr) {
  ApbResult result;
  bool done = false;
  apb.queue({false, addr, 0, 0, [&](const ApbResult& r) {
               result = r;
               done = true;
             }});
  run_until([&] { return done; }, 5000, strf("APB read of 0x%03x", addr));
  return result;
}

ApbResult Tb::apb_write(uint16_t addr, uint32_t data, uint8_t strb) {
  ApbResult result;
  bool done = false;
  apb.queue({true, addr, data, strb, [&](const ApbResult& r) {
               result = r;
               done = true;
             }});
  run_until([&] { return done; }, 5000, strf("APB write of 0x%03x", addr));
  return result;
}

uint8_t Tb::key_cmd(uint8_t cmd, uint8_t keyid, uint8_t mode, const std::array<uint8_t, 32>& key) {
  KeyCommandPtr command = keys.issue(cmd, keyid, mode, key);
  run_until([&] { return command->done; }, 100000,
            strf("key command %u for key ID %u", cmd, keyid));
  return command->status;
}

void Tb::program_key(uint8_t keyid, uint8_t mode, const std::array<uint8_t, 32>& data_key,
                     const std::array<uint8_t, 32>& tweak_key) {
  uint8_t status = key_cmd(KCMD_LOAD_DATA, 0, 0, data_key);
  check(status == KSTAT_OK, "LOAD_DATA returned status %u", status);
  if (mode == MODE_XTS) {
    status = key_cmd(KCMD_LOAD_TWEAK, 0, 0, tweak_key);
    check(status == KSTAT_OK, "LOAD_TWEAK returned status %u", status);
  }
  status = key_cmd(KCMD_COMMIT, keyid, mode);
  check(status == KSTAT_OK, "COMMIT of key ID %u mode %u returned status %u", keyid, mode,
        status);
}

// Reporting

void Tb::check(bool cond, const char* fmt, ...) {
  ++checks_;
  if (cond) return;
  char buf[4096];
  va_list args;
  va_start(args, fmt);
  vsnprintf(buf, sizeof buf, fmt, args);
  va_end(args);
  fail_str(buf);
}

void Tb::fail(const char* fmt, ...) {
  char buf[4096];
  va_list args;
  va_start(args, fmt);
  vsnprintf(buf, sizeof buf, fmt, args);
  va_end(args);
  fail_str(buf);
}

void Tb::fail_str(const std::string& msg) {
  throw Failure(strf("cycle %llu: %s", (unsigned long long)cycle_, msg.c_str()));
}

void Tb::protocol_error(const std::string& msg) {
  ++protocol_errors_;
  fail_str("protocol: " + msg);
}

void Tb::note(const char* fmt, ...) {
  char buf[4096];
  va_list args;
  va_start(args, fmt);
  vsnprintf(buf, sizeof buf, fmt, args);
  va_end(args);
  printf("NOTE %s: %s\n", test_name_.c_str(), buf);
}

void Tb::measure(const std::string& name, double value) {
  printf("MEASURE %s %.4g\n", name.c_str(), value);
  fflush(stdout);
}

void Tb::target_at_least(const std::string& name, double value, double target) {
  this->target(name, value, ">=", value >= target, target);
}

void Tb::target_at_most(const std::string& name, double value, double target) {
  this->target(name, value, "<=", value <= target, target);
}

// run_all.sh compares the printed value with the one held in the known issues, so both are %.4g
void Tb::target(const std::string& name, double value, const char* relation, bool met, double target) {
  ++checks_;
  std::string text = strf("%s %.4g %s %.4g", name.c_str(), value, relation, target);
  printf("TARGET %s %s\n", text.c_str(), met ? "met" : "missed");
  fflush(stdout);
  if (!met) missed_targets_.push_back(text);
}

// Registry

std::vector<TestInfo>& test_registry() {
  static std::vector<TestInfo> registry;
  return registry;
}

TestRegistrar::TestRegistrar(const char* name, TestFn fn, std::vector<uint64_t> seeds) {
  if (seeds.empty()) seeds.push_back(1);
  test_registry().push_back({name, fn, seeds, "", nullptr, nullptr});
}

void register_fixture(const std::string& fixture, const std::type_info& type) {
  static std::map<std::string, const std::type_info*> types;
  auto [it, fresh] = types.emplace(fixture, &type);
  if (!fresh && *it->second != type) {
    fprintf(stderr, "fixture name %s is used by two types\n", fixture.c_str());
    abort();
  }
}

}  // namespace sme_tb
