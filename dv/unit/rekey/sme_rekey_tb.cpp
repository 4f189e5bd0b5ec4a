// Unit testbench of the region build in sme_rekey. Expected lines come from the reference
// model's region build and metadata tags; the AES lanes, the GHASH unit, the metadata cache
// and DRAM are modelled here around the unit.
#include "Vsme_rekey_tb.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

#include "sme_ref.h"

#include <openssl/evp.h>

#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <random>
#include <set>
#include <string>
#include <vector>

namespace {

using sme_ref::Key;
using sme_ref::Line;

constexpr int kAesLatency = 16;
constexpr int kGhashLatency = 4;
constexpr int kBlocks = 4;
constexpr unsigned kTagLsb = 456;
constexpr unsigned kTagBits = 56;
// Generous bound for the engine's own pipeline between the last B and done
constexpr int kDoneSlack = 8;

int passed = 0;
int failed = 0;

void check(bool ok, const std::string& what, unsigned seed, uint64_t cycle) {
  if (ok) {
    passed++;
    return;
  }
  failed++;
  if (failed <= 20) std::printf("FAIL %s (seed %u, cycle %llu)\n", what.c_str(), seed, (unsigned long long)cycle);
}

void die(const char* what) {
  std::printf("fatal: %s\n", what);
  std::exit(2);
}

// One AES-256 block under the internal key, bytes in bus order
std::array<uint8_t, 16> aes_block(const Key& key, const uint8_t* in) {
  std::array<uint8_t, 16> out{};
  int len = 0;
  EVP_CIPHER_CTX* ctx = EVP_CIPHER_CTX_new();
  if (!ctx || EVP_EncryptInit_ex(ctx, EVP_aes_256_ecb(), nullptr, key.data(), nullptr) != 1 ||
      EVP_CIPHER_CTX_set_padding(ctx, 0) != 1 || EVP_EncryptUpdate(ctx, out.data(), &len, in, 16) != 1 ||
      len != 16) {
    die("AES-256-ECB");
  }
  EVP_CIPHER_CTX_free(ctx);
  return out;
}

void put_bytes(uint32_t* words, const uint8_t* bytes, int count) {
  for (int i = 0; i < count / 4; i++) std::memcpy(&words[i], bytes + 4 * i, 4);
}

void get_bytes(const uint32_t* words, uint8_t* bytes, int count) {
  for (int i = 0; i < count / 4; i++) std::memcpy(bytes + 4 * i, &words[i], 4);
}

struct Region {
  uint64_t prot_base;
  unsigned size_sel;
  uint64_t meta_base;
};

class Bench {
 public:
  Bench(unsigned seed, const Region& region) : seed_(seed), rng_(seed), region_(region) {
    dut_ = new Vsme_rekey_tb;
    for (auto& b : key_) b = rng_();
    expect_build();
  }
  ~Bench() {
#if VM_COVERAGE
    Verilated::threadContextp()->coveragep()->write();
#endif
    dut_->final();
    delete dut_;
  }

  void run() {
    idle_inputs();
    dut_->rst_n = 0;
    for (int i = 0; i < 4; i++) tick();
    dut_->rst_n = 1;
    tick();

    // Random stalls everywhere
    stall_percent_ = 30;
    uint64_t cycles = build("random stalls", false, -1);
    std::printf("build with random stalls: %llu cycles\n", (unsigned long long)cycles);

    // Reset part way, then a build from the first cycle after reset at full speed
    stall_percent_ = 10;
    build_with_reset(std::uniform_int_distribution<int>(1000, int(expected_.size() / 2))(rng_));
    stall_percent_ = 0;
    dram_latency_max_ = 60;
    cycles = build("full speed", false, -1);
    std::printf("build at full speed, %zu lines: %llu cycles\n", expected_.size(), (unsigned long long)cycles);
    check(cycles < expected_.size() + 400, "full-speed build within one line per clock plus latency", seed_, cycle_);

    // One failed write: every line is still written, done comes with failed
    stall_percent_ = 10;
    dram_latency_max_ = 100;
    build("one write error", true, std::uniform_int_distribution<int>(0, int(expected_.size() - 1))(rng_));
  }

 private:
  struct Pending {
    uint64_t cycle;
    std::array<uint8_t, 64> data;
  };
  struct BResp {
    uint64_t cycle;
    unsigned idx;
    bool error;
  };

  // The reference model's build of this region, and every line it leaves in DRAM
  void expect_build() {
    sme_ref::Model model;
    using namespace sme_ref::reg;
    bool ok = true;
    ok &= !model.apb_write(kProtBaseLo, uint32_t(region_.prot_base & 0xC0000000u)).slverr;
    ok &= !model.apb_write(kProtBaseHi, uint32_t(region_.prot_base >> 32)).slverr;
    ok &= !model.apb_write(kProtSize, region_.size_sel).slverr;
    ok &= !model.apb_write(kMetaBaseLo, uint32_t(region_.meta_base & 0xF0000000u)).slverr;
    ok &= !model.apb_write(kMetaBaseHi, uint32_t(region_.meta_base >> 32)).slverr;
    ok &= !model.apb_write(kRegionCtrl, 1).slverr;
    ok &= model.key_command(sme_ref::KeyCmd::LoadData, 0, sme_ref::Mode::Off, key_) == sme_ref::KeyStatus::Ok;
    ok &= model.key_command(sme_ref::KeyCmd::CommitInternal, 0, sme_ref::Mode::Off, key_) ==
          sme_ref::KeyStatus::Ok;
    ok &= model.build_region();
    if (!ok) die("reference model refused the region or the build");

    const sme_ref::GcmState& gcm = model.gcm();
    const sme_ref::RegionMap& map = gcm.region();
    const Key& internal = model.keys().internal_key();
    for (unsigned level = 0; level <= map.node_levels(); level++) {
      for (uint64_t i = 0; i < map.level_nodes(level); i++) {
        uint64_t addr = map.node_addr(level, i);
        Line content = level == 0 ? sme_ref::pack(gcm.counter_line(i)) : sme_ref::pack(sme_ref::TreeNode{});
        sme_ref::set_bits(content, kTagLsb, kTagBits, sme_ref::meta_tag(internal, addr, 0, content));
        expected_[addr >> 6] = content;
      }
    }
    std::printf("region %llu GiB: %u node levels, %zu lines\n", (unsigned long long)(map.prot_size >> 30),
                map.node_levels(), expected_.size());

    // GHASH of the all-zero AAD, from OpenSSL alone: a tag XOR its E(K, J0) for one line
    uint64_t addr = map.node_addr(0, 0);
    sme_ref::Iv iv = sme_ref::meta_iv(addr, 0);
    uint8_t j0[16] = {};
    std::memcpy(j0, iv.data(), 12);
    j0[15] = 1;
    std::array<uint8_t, 16> mask = aes_block(internal, j0);
    uint64_t mask_tag = 0;
    for (int k = 0; k < 7; k++) mask_tag |= uint64_t(mask[k]) << (8 * k);
    zero_hash_ = sme_ref::meta_tag(internal, addr, 0, Line{}) ^ mask_tag;
    internal_ = internal;
  }

  void idle_inputs() {
    dut_->prot_size_sel = region_.size_sel;
    dut_->meta_base = uint32_t(region_.meta_base >> 28);
    dut_->build_start = 0;
    dut_->inval_done = 0;
    dut_->aes_req_ready = 0;
    dut_->aes_rsp_valid = 0;
    dut_->ghash_req_ready = 0;
    dut_->ghash_rsp_valid = 0;
    dut_->ghash_rsp_tag = 0;
    dut_->dram_w_ready = 0;
    dut_->dram_b_valid = 0;
    dut_->dram_b_idx = 0;
    dut_->dram_b_resp = 0;
  }

  bool stall() { return stall_percent_ && int(rng_() % 100) < stall_percent_; }

  // Drives the models' outputs for this cycle, checks the unit's outputs, then clocks
  void tick() {
    bool in_reset = !dut_->rst_n;

    // Results due now
    dut_->aes_rsp_valid = !aes_pending_.empty() && aes_pending_.front().cycle == cycle_;
    if (dut_->aes_rsp_valid) {
      put_bytes(dut_->aes_rsp_data.data(), aes_pending_.front().data.data(), 64);
      aes_pending_.pop_front();
    } else {
      for (int i = 0; i < 16; i++) dut_->aes_rsp_data[i] = rng_();
    }
    dut_->ghash_rsp_valid = ghash_due_ == cycle_;
    dut_->ghash_rsp_tag = dut_->ghash_rsp_valid ? zero_hash_ : rng_() & ((uint64_t{1} << 56) - 1);
    dut_->inval_done = inval_due_ == cycle_;
    dut_->dram_b_valid = 0;
    if (!b_queue_.empty() && b_queue_.front().cycle <= cycle_) {
      dut_->dram_b_valid = 1;
      dut_->dram_b_idx = b_queue_.front().idx;
      dut_->dram_b_resp = b_queue_.front().error ? 2 : 0;
      b_queue_.pop_front();
      b_open_--;
    }

    // Readys, the lanes and the hash unit take whatever they grant
    dut_->aes_req_ready = !in_reset && !stall();
    dut_->ghash_req_ready = !in_reset && !stall();
    dut_->dram_w_ready = !in_reset && !stall();

    dut_->clk = 0;
    dut_->eval();
    if (!in_reset) sample();
    dut_->clk = 1;
    dut_->eval();
    cycle_++;
    dut_->build_start = 0;
  }

  void sample() {
    // Invalidation before anything else
    if (dut_->inval_req) {
      check(!dut_->aes_req_valid && !dut_->ghash_req_valid && !dut_->dram_w_valid, "nothing issued during invalidation",
            seed_, cycle_);
      if (!inval_seen_) {
        inval_seen_ = true;
        inval_due_ = cycle_ + 1 + rng_() % 20;
      }
    } else if (inval_seen_ && inval_due_ > cycle_) {
      check(false, "invalidation request held until done", seed_, cycle_);
    }
    if (dut_->aes_req_valid || dut_->ghash_req_valid || dut_->dram_w_valid) {
      check(inval_seen_ && inval_due_ < cycle_, "work starts after the invalidation", seed_, cycle_);
    }

    // Hash request
    if (dut_->ghash_req_valid && dut_->ghash_req_ready) {
      bool zero = true;
      for (int i = 0; i < 16; i++) zero &= dut_->ghash_req_data[i] == 0;
      check(dut_->ghash_req_meta && dut_->ghash_req_internal && zero && dut_->ghash_req_mask == 0,
            "hash of the zero AAD under the internal key", seed_, cycle_);
      ghash_due_ = cycle_ + kGhashLatency;
      ghash_requests_++;
    }

    // Tag masks, four J0 blocks encrypted under the internal key
    if (dut_->aes_req_valid && dut_->aes_req_ready) {
      check(dut_->aes_req_internal && dut_->aes_req_key_sel == 0, "AES request under the internal key", seed_,
            cycle_);
      check(ghash_requests_ == 1 && ghash_due_ < cycle_, "masks only after the hash", seed_, cycle_);
      Pending p;
      p.cycle = cycle_ + kAesLatency;
      uint8_t blocks[64];
      get_bytes(dut_->aes_req_data.data(), blocks, 64);
      for (int b = 0; b < kBlocks; b++) {
        std::array<uint8_t, 16> out = aes_block(internal_, blocks + 16 * b);
        std::memcpy(p.data.data() + 16 * b, out.data(), 16);
      }
      aes_pending_.push_back(p);
    }

    // DRAM writes against the reference build
    if (dut_->dram_w_valid && dut_->dram_w_ready) {
      uint64_t line = dut_->dram_w_line;
      Line data;
      get_bytes(dut_->dram_w_data.data(), data.data(), 64);
      bool strobes = true;
      strobes = dut_->dram_w_strb == ~uint64_t{0};
      check(strobes && !dut_->dram_w_poison, "whole line without poison", seed_, cycle_);
      auto found = expected_.find(line);
      if (found == expected_.end()) {
        check(false, "line outside the tree: " + std::to_string(line << 6), seed_, cycle_);
      } else {
        bool first = written_.insert(line).second;
        check(first, "line written once", seed_, cycle_);
        bool same = data == found->second;
        if (!same && failed < 20) {
          std::printf("  line %010llx\n  seen     %s\n  expected %s\n", (unsigned long long)(line << 6),
                      sme_ref::hex(data).c_str(), sme_ref::hex(found->second).c_str());
        }
        check(same, "line content and tag", seed_, cycle_);
      }
      BResp b;
      b.cycle = std::max(cycle_ + 1 + rng_() % dram_latency_max_, b_queue_.empty() ? 0 : b_queue_.back().cycle);
      b.idx = dut_->dram_w_idx;
      b.error = int(writes_) == error_line_;
      b_queue_.push_back(b);
      b_open_++;
      writes_++;
    }

    // Done only once every line has its B
    if (dut_->build_done) {
      done_seen_ = true;
      done_failed_ = dut_->build_failed;
      check(written_.size() == expected_.size(), "done after every line", seed_, cycle_);
      check(b_open_ == 0, "done after every B", seed_, cycle_);
      check(cycle_ <= last_b_cycle_ + kDoneSlack, "done soon after the last B", seed_, cycle_);
    }
    if (dut_->dram_b_valid) last_b_cycle_ = cycle_;
  }

  void start_build() {
    written_.clear();
    writes_ = 0;
    inval_seen_ = false;
    inval_due_ = ~uint64_t{0};
    ghash_due_ = ~uint64_t{0};
    ghash_requests_ = 0;
    done_seen_ = false;
    done_failed_ = false;
    last_b_cycle_ = cycle_;
    dut_->build_start = 1;
    tick();
  }

  // One build to the end; returns its length in cycles
  uint64_t build(const char* name, bool with_error, int error_line) {
    error_line_ = with_error ? error_line : -1;
    uint64_t begin = cycle_;
    start_build();
    uint64_t limit = cycle_ + 20 * expected_.size() + 10000;
    while (!done_seen_ && cycle_ < limit) tick();
    check(done_seen_, std::string(name) + ": build finished", seed_, cycle_);
    check(done_failed_ == with_error, std::string(name) + ": failed flag", seed_, cycle_);
    uint64_t length = cycle_ - begin;
    for (int i = 0; i < 200; i++) tick();
    check(!dut_->build_done && b_open_ == 0 && aes_pending_.empty(), std::string(name) + ": quiet after done", seed_,
          cycle_);
    return length;
  }

  // Lines, B responses and lane results in flight are dropped with the reset, as the
  // master port and the lanes drop them
  void build_with_reset(int after_writes) {
    error_line_ = -1;
    start_build();
    while (int(writes_) < after_writes) tick();
    for (int i = 0; i < int(rng_() % 50); i++) tick();
    dut_->rst_n = 0;
    aes_pending_.clear();
    b_queue_.clear();
    b_open_ = 0;
    ghash_due_ = ~uint64_t{0};
    inval_due_ = ~uint64_t{0};
    for (int i = 0; i < 3; i++) tick();
    dut_->rst_n = 1;
    check(!done_seen_, "no done from a build cut by reset", seed_, cycle_);
    std::printf("reset after %u of %zu lines\n", writes_, expected_.size());
  }

  unsigned seed_;
  std::mt19937_64 rng_;
  Region region_;
  Vsme_rekey_tb* dut_;
  Key key_{};
  Key internal_{};
  uint64_t zero_hash_ = 0;
  std::map<uint64_t, Line> expected_;
  std::set<uint64_t> written_;
  std::deque<Pending> aes_pending_;
  std::deque<BResp> b_queue_;
  uint64_t cycle_ = 0;
  int stall_percent_ = 0;
  uint64_t dram_latency_max_ = 100;
  int error_line_ = -1;
  unsigned writes_ = 0;
  unsigned b_open_ = 0;
  bool inval_seen_ = false;
  uint64_t inval_due_ = ~uint64_t{0};
  uint64_t ghash_due_ = ~uint64_t{0};
  unsigned ghash_requests_ = 0;
  bool done_seen_ = false;
  bool done_failed_ = false;
  uint64_t last_b_cycle_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  unsigned seed = 1;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) seed = std::stoul(arg.substr(6));
  }
  // 1 GiB region at 4 GiB, carve-out at 8.75 GiB, so address bits above 32 are exercised
  Region region{uint64_t{4} << 30, 0, uint64_t{0x230000000}};
  {
    Bench bench(seed, region);
    bench.run();
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 && passed > 0 ? 0 : 1;
}
