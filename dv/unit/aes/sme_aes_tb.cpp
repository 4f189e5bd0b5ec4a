// Unit testbench of sme_aes against OpenSSL AES-256-ECB
#include <openssl/aes.h>
#include <openssl/evp.h>

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vsme_aes_tb.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

constexpr unsigned kLatency = 16;
constexpr unsigned kAgeLimit = 48;
constexpr unsigned kMaxWait = 64;
constexpr unsigned kKeyIds = 128;
constexpr unsigned kTagBits = 8;

enum KeySel : unsigned { kEnc = 0, kDec = 1, kTweak = 2 };

using Block = std::array<uint8_t, 16>;
using Key = std::array<uint8_t, 32>;

unsigned passed = 0;
unsigned failed = 0;
unsigned reported = 0;

void check(bool ok, const std::string& what) {
  if (ok) {
    ++passed;
    return;
  }
  ++failed;
  if (reported++ < 40) std::printf("FAIL %s\n", what.c_str());
}

std::string hex(const uint8_t* bytes, unsigned count) {
  std::string text;
  char digits[3];
  for (unsigned i = 0; i < count; i++) {
    std::snprintf(digits, sizeof digits, "%02x", bytes[i]);
    text += digits;
  }
  return text;
}

// Bit fields of Verilator port values

template <typename T>
void set_field(T& signal, unsigned lsb, unsigned width, uint64_t value) {
  const uint64_t mask = (width >= 64 ? ~0ull : ((1ull << width) - 1)) << lsb;
  signal = static_cast<T>((static_cast<uint64_t>(signal) & ~mask) | ((value << lsb) & mask));
}

template <typename T>
uint64_t get_field(const T& signal, unsigned lsb, unsigned width) {
  return (static_cast<uint64_t>(signal) >> lsb) & ((1ull << width) - 1);
}

template <std::size_t N>
void put_bytes(VlWide<N>& signal, unsigned lsb, const uint8_t* bytes, unsigned count) {
  for (unsigned k = 0; k < count; k++) {
    const unsigned bit = lsb + 8 * k;
    uint32_t& word = signal[bit / 32];
    word = (word & ~(0xffu << (bit % 32))) | (uint32_t(bytes[k]) << (bit % 32));
  }
}

template <std::size_t N>
void get_bytes(const VlWide<N>& signal, unsigned lsb, uint8_t* bytes, unsigned count) {
  for (unsigned k = 0; k < count; k++) {
    const unsigned bit = lsb + 8 * k;
    bytes[k] = uint8_t(signal[bit / 32] >> (bit % 32));
  }
}

// OpenSSL reference

class Reference {
 public:
  Reference() : ctx_(EVP_CIPHER_CTX_new()) {}
  ~Reference() { EVP_CIPHER_CTX_free(ctx_); }

  // Any OpenSSL failure ends the run, since nothing can be checked without it
  Block run(const Key& key, bool decrypt, const Block& in) {
    Block out{};
    int length = 0;
    const bool ok =
        ctx_ &&
        EVP_CipherInit_ex(ctx_, EVP_aes_256_ecb(), nullptr, key.data(), nullptr, decrypt ? 0 : 1) &&
        EVP_CIPHER_CTX_set_padding(ctx_, 0) &&
        EVP_CipherUpdate(ctx_, out.data(), &length, in.data(), int(in.size())) && length == 16;
    if (!ok) {
      std::printf("OpenSSL AES-256-ECB failed\n%u passed, %u failed\n", passed, failed + 1);
      std::exit(2);
    }
    return out;
  }

 private:
  EVP_CIPHER_CTX* ctx_;
};

Reference reference;

// Our own AES-256 key expansion, for the decryption start key

uint8_t gf_mul(uint8_t a, uint8_t b) {
  uint8_t product = 0;
  while (b) {
    if (b & 1) product ^= a;
    a = uint8_t((a << 1) ^ ((a & 0x80) ? 0x1b : 0));
    b >>= 1;
  }
  return product;
}

uint8_t sbox(uint8_t x) {
  uint8_t inverse = 0;
  for (unsigned candidate = 1; x && candidate < 256; candidate++) {
    if (gf_mul(x, uint8_t(candidate)) == 1) inverse = uint8_t(candidate);
  }
  uint8_t result = 0x63;
  for (unsigned i = 0; i < 8; i++) {
    unsigned bit = 0;
    for (unsigned j : {0u, 4u, 5u, 6u, 7u}) bit ^= (inverse >> ((i + j) % 8)) & 1;
    result ^= uint8_t(bit << i);
  }
  return result;
}

std::array<uint8_t, 256> make_sbox() {
  std::array<uint8_t, 256> table{};
  for (unsigned x = 0; x < 256; x++) table[x] = sbox(uint8_t(x));
  return table;
}

const std::array<uint8_t, 256> kSbox = make_sbox();

// Words w[0..59], byte 0 of each word first
std::array<uint8_t, 240> expand_key(const Key& key) {
  std::array<uint8_t, 240> w{};
  std::copy(key.begin(), key.end(), w.begin());
  uint8_t rcon = 1;
  for (unsigned i = 8; i < 60; i++) {
    uint8_t temp[4];
    std::memcpy(temp, &w[4 * (i - 1)], 4);
    if (i % 8 == 0) {
      const uint8_t first = temp[0];
      temp[0] = uint8_t(kSbox[temp[1]] ^ rcon);
      temp[1] = kSbox[temp[2]];
      temp[2] = kSbox[temp[3]];
      temp[3] = kSbox[first];
      rcon = gf_mul(rcon, 2);
    } else if (i % 8 == 4) {
      for (uint8_t& byte : temp) byte = kSbox[byte];
    }
    for (unsigned k = 0; k < 4; k++) w[4 * i + k] = w[4 * (i - 8) + k] ^ temp[k];
  }
  return w;
}

Key start_key(const Key& key) {
  const auto w = expand_key(key);
  Key result{};
  std::copy(w.begin() + 4 * 52, w.end(), result.begin());
  return result;
}

// Key table behind keyrd_*

struct KeyTable {
  std::array<Key, kKeyIds> data{};
  std::array<Key, kKeyIds> decrypt{};
  std::array<Key, kKeyIds> tweak{};
  Key internal{};

  void set_data(unsigned id, const Key& key) {
    data[id] = key;
    decrypt[id] = start_key(key);
  }

  // What the table returns for a read
  const Key& lookup(unsigned id, bool use_internal, unsigned sel) const {
    if (use_internal) return internal;
    if (sel == kDec) return decrypt[id];
    if (sel == kTweak) return tweak[id];
    return data[id];
  }
};

Key random_key(std::mt19937_64& rng) {
  Key key{};
  for (auto& byte : key) byte = uint8_t(rng());
  return key;
}

// One operation as a requester presents it
struct Op {
  unsigned keyid = 0;
  bool internal = false;
  unsigned key_sel = kEnc;
  unsigned tag = 0;
  std::vector<uint8_t> data;
};

struct Expected {
  uint64_t cycle;
  unsigned tag;
  std::vector<uint8_t> data;
};

// Result of an operation under the table as it stands at the key read
std::vector<uint8_t> predict(const KeyTable& table, const Op& op) {
  const bool decrypt = !op.internal && op.key_sel == kDec;
  const Key& key = op.internal                ? table.internal
                   : op.key_sel == kTweak ? table.tweak[op.keyid]
                                          : table.data[op.keyid];
  std::vector<uint8_t> result(op.data.size());
  for (std::size_t b = 0; b < op.data.size(); b += 16) {
    Block in{};
    std::copy(op.data.begin() + long(b), op.data.begin() + long(b) + 16, in.begin());
    const Block out = reference.run(key, decrypt, in);
    std::copy(out.begin(), out.end(), result.begin() + long(b));
  }
  return result;
}

// Port access of one lane group
struct DataPorts {
  static constexpr unsigned kRequesters = 5;
  static constexpr unsigned kBytes = 64;
  static constexpr const char* kName = "data";
  static constexpr const char* kNames[kRequesters] = {"xts_rd", "gcm_rd", "rekey", "xts_wr",
                                                      "gcm_wr"};
  static auto& valid(Vsme_aes_tb* top) { return top->data_req_valid; }
  static auto& keyid(Vsme_aes_tb* top) { return top->data_req_keyid; }
  static auto& internal(Vsme_aes_tb* top) { return top->data_req_internal; }
  static auto& key_sel(Vsme_aes_tb* top) { return top->data_req_key_sel; }
  static auto& data(Vsme_aes_tb* top) { return top->data_req_data; }
  static auto& tag(Vsme_aes_tb* top) { return top->data_req_tag; }
  static auto& ready(Vsme_aes_tb* top) { return top->data_req_ready; }
  static auto& rsp_valid(Vsme_aes_tb* top) { return top->data_rsp_valid; }
  static auto& rsp_data(Vsme_aes_tb* top) { return top->data_rsp_data; }
  static auto& rsp_tag(Vsme_aes_tb* top) { return top->data_rsp_tag; }
  static auto& rd_valid(Vsme_aes_tb* top) { return top->keyrd_data_valid; }
  static auto& rd_keyid(Vsme_aes_tb* top) { return top->keyrd_data_keyid; }
  static auto& rd_internal(Vsme_aes_tb* top) { return top->keyrd_data_internal; }
  static auto& rd_key_sel(Vsme_aes_tb* top) { return top->keyrd_data_key_sel; }
  static auto& rd_key(Vsme_aes_tb* top) { return top->keyrd_data_key; }
};

struct MaskPorts {
  static constexpr unsigned kRequesters = 4;
  static constexpr unsigned kBytes = 16;
  static constexpr const char* kName = "mask";
  static constexpr const char* kNames[kRequesters] = {"meta", "tweak", "mask", "keys"};
  static auto& valid(Vsme_aes_tb* top) { return top->mask_req_valid; }
  static auto& keyid(Vsme_aes_tb* top) { return top->mask_req_keyid; }
  static auto& internal(Vsme_aes_tb* top) { return top->mask_req_internal; }
  static auto& key_sel(Vsme_aes_tb* top) { return top->mask_req_key_sel; }
  static auto& data(Vsme_aes_tb* top) { return top->mask_req_data; }
  static auto& tag(Vsme_aes_tb* top) { return top->mask_req_tag; }
  static auto& ready(Vsme_aes_tb* top) { return top->mask_req_ready; }
  static auto& rsp_valid(Vsme_aes_tb* top) { return top->mask_rsp_valid; }
  static auto& rsp_data(Vsme_aes_tb* top) { return top->mask_rsp_data; }
  static auto& rsp_tag(Vsme_aes_tb* top) { return top->mask_rsp_tag; }
  static auto& rd_valid(Vsme_aes_tb* top) { return top->keyrd_mask_valid; }
  static auto& rd_keyid(Vsme_aes_tb* top) { return top->keyrd_mask_keyid; }
  static auto& rd_internal(Vsme_aes_tb* top) { return top->keyrd_mask_internal; }
  static auto& rd_key_sel(Vsme_aes_tb* top) { return top->keyrd_mask_key_sel; }
  static auto& rd_key(Vsme_aes_tb* top) { return top->keyrd_mask_key; }
};

// Traffic mix of one phase
struct Mix {
  double request = 0.0;   // chance that an idle requester starts an operation
  double internal = 0.1;  // chance that an operation uses the internal key
  unsigned keyids = kKeyIds;
};

// Requesters, scheduler model and result checks of one lane group
template <typename Ports>
class Group {
 public:
  static constexpr unsigned N = Ports::kRequesters;
  static constexpr const char* kGroup = Ports::kName;

  Group(Vsme_aes_tb* top, KeyTable& table) : top_(top), table_(table) {}

  std::array<Mix, N> mix{};
  std::array<uint64_t, N> granted{};
  std::array<unsigned, N> max_wait{};
  unsigned order_errors = 0;
  unsigned key_read_errors = 0;
  unsigned reset_errors = 0;

  void reset_model() {
    for (auto& queue : expected_) queue.clear();
    age_.fill(0);
    wait_.fill(0);
  }

  void clear_stats() {
    granted.fill(0);
    max_wait.fill(0);
    order_errors = 0;
    key_read_errors = 0;
    reset_errors = 0;
  }

  bool idle() const {
    for (unsigned i = 0; i < N; i++) {
      if (active_[i] || !script_[i].empty() || !expected_[i].empty()) return false;
    }
    return true;
  }

  // Directed operations go ahead of the random mix
  void queue(unsigned i, const Op& op) { script_[i].push_back(op); }

  void stop_requests() {
    for (auto& m : mix) m.request = 0.0;
  }

  // Before the clock edge: check the outputs of this cycle
  void sample(uint64_t now, bool in_reset) {
    const unsigned ready = unsigned(Ports::ready(top_));
    const unsigned rsp_valid = unsigned(Ports::rsp_valid(top_));
    unsigned valid = 0;
    for (unsigned i = 0; i < N; i++) valid |= unsigned(active_[i]) << i;

    // Scheduler against its rule
    unsigned expect_grant = 0;
    if (!in_reset) {
      unsigned urgent = 0;
      for (unsigned i = 0; i < N; i++) {
        if ((valid >> i & 1) && age_[i] >= kAgeLimit) urgent |= 1u << i;
      }
      const unsigned candidates = urgent ? urgent : valid;
      if (candidates) expect_grant = candidates & (~candidates + 1);
    }
    if (in_reset && ready) ++reset_errors;
    if (ready != expect_grant) {
      ++order_errors;
      if (reported++ < 40) {
        std::printf("FAIL %s grant %02x, expected %02x at cycle %llu\n", Ports::kName, ready,
                    expect_grant, static_cast<unsigned long long>(now));
      }
    }

    // Key read of the grant
    key_pending_ = false;
    if (Ports::rd_valid(top_) != (ready ? 1 : 0)) ++key_read_errors;
    if (ready && Ports::rd_valid(top_)) {
      const unsigned i = unsigned(__builtin_ctz(ready));
      const Op& op = op_[i];
      const bool rd_internal = Ports::rd_internal(top_);
      const unsigned rd_sel = Ports::rd_key_sel(top_);
      const unsigned rd_keyid = Ports::rd_keyid(top_);
      const bool ok = op.internal ? (rd_internal && rd_sel == kEnc)
                                  : (!rd_internal && rd_sel == op.key_sel && rd_keyid == op.keyid);
      if (!ok) ++key_read_errors;
      key_pending_ = true;
      next_key_ = table_.lookup(rd_keyid, rd_internal, rd_sel);
    }

    // Results due now
    for (unsigned i = 0; i < N; i++) {
      const bool due = !expected_[i].empty() && expected_[i].front().cycle == now;
      const bool got = rsp_valid >> i & 1;
      if (in_reset) {
        if (got) ++reset_errors;
        continue;
      }
      const std::string name = Ports::kNames[i];
      if (got && !due) {
        check(false, name + " unexpected result at cycle " + std::to_string(now));
      } else if (due && !got) {
        check(false, name + " missing result at cycle " + std::to_string(now));
        expected_[i].pop_front();
      } else if (due && got) {
        const Expected& e = expected_[i].front();
        std::vector<uint8_t> data(Ports::kBytes);
        get_bytes(Ports::rsp_data(top_), i * Ports::kBytes * 8, data.data(), Ports::kBytes);
        const unsigned tag = unsigned(get_field(Ports::rsp_tag(top_), i * kTagBits, kTagBits));
        for (unsigned b = 0; b < Ports::kBytes; b += 16) {
          const bool ok = std::equal(data.begin() + b, data.begin() + b + 16, e.data.begin() + b);
          check(ok && tag == e.tag, name + " block " + std::to_string(b / 16) + " tag " +
                                        std::to_string(tag) + " got " + hex(&data[b], 16) +
                                        " expected " + hex(&e.data[b], 16));
        }
        expected_[i].pop_front();
      }
    }

    // Grants become expected results
    for (unsigned i = 0; i < N; i++) {
      if (!(ready >> i & 1) || !active_[i]) continue;
      expected_[i].push_back({now + kLatency, op_[i].tag, predict(table_, op_[i])});
      granted[i]++;
      max_wait[i] = std::max(max_wait[i], wait_[i] + 1);
    }

    // Scheduler model state
    for (unsigned i = 0; i < N; i++) {
      const bool waiting = (valid >> i & 1) && !(expect_grant >> i & 1);
      if (in_reset || !waiting) {
        age_[i] = 0;
      } else if (age_[i] < kAgeLimit) {
        age_[i]++;
      }
      wait_[i] = (!in_reset && (valid >> i & 1) && !(ready >> i & 1)) ? wait_[i] + 1 : 0;
    }
    last_ready_ = in_reset ? 0 : ready;
  }

  // After the clock edge: key table answer and the requests of the next cycle
  void drive(std::mt19937_64& rng) {
    // Without a read the table output is junk, and the lanes must not use it
    if (!key_pending_) next_key_ = random_key(rng);
    put_bytes(Ports::rd_key(top_), 0, next_key_.data(), 32);

    std::uniform_real_distribution<double> chance(0.0, 1.0);
    for (unsigned i = 0; i < N; i++) {
      if (last_ready_ >> i & 1) active_[i] = false;
      if (!active_[i] && !script_[i].empty()) {
        op_[i] = script_[i].front();
        script_[i].pop_front();
        active_[i] = true;
      } else if (!active_[i] && chance(rng) < mix[i].request) {
        start(i, rng);
      }
      present(i);
    }
  }

 private:
  void start(unsigned i, std::mt19937_64& rng) {
    std::uniform_real_distribution<double> chance(0.0, 1.0);
    Op& op = op_[i];
    op.keyid = unsigned(rng() % mix[i].keyids);
    op.internal = chance(rng) < mix[i].internal;
    op.key_sel = unsigned(rng() % 3);
    op.tag = unsigned(rng() & 0xff);
    op.data.resize(Ports::kBytes);
    for (auto& byte : op.data) byte = uint8_t(rng());
    active_[i] = true;
  }

  void present(unsigned i) {
    const Op& op = op_[i];
    set_field(Ports::valid(top_), i, 1, active_[i]);
    set_field(Ports::keyid(top_), i * 7, 7, op.keyid);
    set_field(Ports::internal(top_), i, 1, op.internal);
    set_field(Ports::key_sel(top_), i * 2, 2, op.key_sel);
    set_field(Ports::tag(top_), i * kTagBits, kTagBits, op.tag);
    if (!op.data.empty()) {
      put_bytes(Ports::data(top_), i * Ports::kBytes * 8, op.data.data(), Ports::kBytes);
    }
  }

  Vsme_aes_tb* top_;
  KeyTable& table_;
  std::array<Op, N> op_{};
  std::array<std::deque<Op>, N> script_{};
  std::array<bool, N> active_{};
  std::array<std::deque<Expected>, N> expected_{};
  std::array<unsigned, N> age_{};
  std::array<unsigned, N> wait_{};
  unsigned last_ready_ = 0;
  bool key_pending_ = false;
  Key next_key_{};
};

class Bench {
 public:
  explicit Bench(VerilatedContext* context)
      : context_(context),
        top_(new Vsme_aes_tb{context}),
        data_(top_.get(), table_),
        mask_(top_.get(), table_) {
    top_->clk = 0;
    top_->rst_n = 0;
    top_->data_req_valid = 0;
    top_->mask_req_valid = 0;
  }

  ~Bench() { top_->final(); }

  KeyTable table_;
  std::mt19937_64 rng_{1};

  void seed(uint64_t value) { rng_.seed(value); }

  void reset(unsigned cycles) {
    top_->rst_n = 0;
    for (unsigned c = 0; c < cycles; c++) step();
    top_->rst_n = 1;
  }

  void step() {
    const bool in_reset = !top_->rst_n;
    top_->clk = 0;
    top_->eval();
    data_.sample(now_, in_reset);
    mask_.sample(now_, in_reset);
    if (in_reset) {
      data_.reset_model();
      mask_.reset_model();
    }
    top_->clk = 1;
    top_->eval();
    now_++;
    data_.drive(rng_);
    mask_.drive(rng_);
  }

  // Run until every request is served and every result is back
  bool drain(unsigned limit) {
    data_.stop_requests();
    mask_.stop_requests();
    for (unsigned c = 0; c < limit; c++) {
      if (data_.idle() && mask_.idle()) return true;
      step();
    }
    return data_.idle() && mask_.idle();
  }

  Group<DataPorts>& data() { return data_; }
  Group<MaskPorts>& mask() { return mask_; }

  // Assertion failures of the bound checkers since the last call
  bool assertions_quiet() {
    const bool quiet = !context_->gotError();
    context_->gotError(false);
    return quiet;
  }

  void fill_table() {
    for (unsigned id = 0; id < kKeyIds; id++) {
      table_.set_data(id, random_key(rng_));
      table_.tweak[id] = random_key(rng_);
    }
    table_.internal = random_key(rng_);
  }

  // Rewrite one random entry, so that back-to-back operations see key changes
  void churn_table(unsigned keyids) {
    const unsigned id = unsigned(rng_() % keyids);
    switch (rng_() % 4) {
      case 0: table_.set_data(id, random_key(rng_)); break;
      case 1: table_.tweak[id] = random_key(rng_); break;
      case 2: table_.internal = random_key(rng_); break;
      default: break;
    }
  }

 private:
  VerilatedContext* context_;
  std::unique_ptr<Vsme_aes_tb> top_;
  Group<DataPorts> data_;
  Group<MaskPorts> mask_;
  uint64_t now_ = 0;
};

template <typename G>
void check_group(G& group, const std::string& phase, bool expect_all_served) {
  const std::string name = phase + " " + G::kGroup;
  check(group.order_errors == 0,
        name + " grant order, " + std::to_string(group.order_errors) + " errors");
  check(group.key_read_errors == 0,
        name + " key reads, " + std::to_string(group.key_read_errors) + " errors");
  check(group.reset_errors == 0,
        name + " quiet in reset, " + std::to_string(group.reset_errors) + " errors");
  for (unsigned i = 0; i < G::N; i++) {
    const std::string requester = name + " requester " + std::to_string(i);
    check(group.max_wait[i] <= kMaxWait,
          requester + " waited " + std::to_string(group.max_wait[i]) + " cycles");
    if (expect_all_served) check(group.granted[i] > 0, requester + " served");
  }
}

void begin_phase(Bench& bench, uint64_t seed) {
  bench.seed(seed);
  bench.data().clear_stats();
  bench.mask().clear_stats();
}

void end_phase(Bench& bench, const std::string& phase, bool expect_all_served) {
  check(bench.drain(1000), phase + " drained");
  check(bench.assertions_quiet(), phase + " checker assertions");
  check_group(bench.data(), phase, expect_all_served);
  check_group(bench.mask(), phase, expect_all_served);

  std::printf("%-16s data", phase.c_str());
  for (auto g : bench.data().granted) std::printf(" %6llu", static_cast<unsigned long long>(g));
  std::printf("  mask");
  for (auto g : bench.mask().granted) std::printf(" %6llu", static_cast<unsigned long long>(g));
  std::printf("  longest wait %u/%u\n",
              *std::max_element(bench.data().max_wait.begin(), bench.data().max_wait.end()),
              *std::max_element(bench.mask().max_wait.begin(), bench.mask().max_wait.end()));
}

void set_mix(Bench& bench, const Mix& data, const Mix& mask) {
  bench.data().mix.fill(data);
  bench.mask().mix.fill(mask);
}

// Random traffic for some cycles, with key table changes between operations
void run(Bench& bench, unsigned cycles, bool churn, unsigned keyids = kKeyIds) {
  for (unsigned c = 0; c < cycles; c++) {
    if (churn) bench.churn_table(keyids);
    bench.step();
  }
}

// Start keys from our expansion against OpenSSL's own key schedule
void test_key_expansion() {
  std::mt19937_64 rng(7);
  for (unsigned n = 0; n < 256; n++) {
    const Key key = random_key(rng);
    const Key start = start_key(key);
    AES_KEY schedule;
    AES_set_encrypt_key(key.data(), 256, &schedule);

    // OpenSSL keeps words either as bytes in memory order or as big-endian values, and the
    // first eight words (the key itself) tell us which
    auto word_byte = [&](unsigned word, unsigned k, bool memory_order) {
      const uint32_t value = schedule.rd_key[word];
      if (memory_order) return reinterpret_cast<const uint8_t*>(&schedule.rd_key[word])[k];
      return uint8_t(value >> (24 - 8 * k));
    };
    bool memory_order = true;
    bool big_endian = true;
    for (unsigned k = 0; k < 32; k++) {
      memory_order = memory_order && word_byte(k / 4, k % 4, true) == key[k];
      big_endian = big_endian && word_byte(k / 4, k % 4, false) == key[k];
    }
    bool ok = schedule.rounds == 14 && (memory_order || big_endian);
    for (unsigned k = 0; k < 32; k++) {
      ok = ok && start[k] == word_byte(52 + k / 4, k % 4, memory_order);
    }
    check(ok, "start key of " + hex(key.data(), 32));
  }
  std::printf("%-16s 256 keys\n", "key expansion");
}

// Power-up reset with every requester asking, served from the first cycle after it
void test_reset_start(Bench& bench) {
  begin_phase(bench, 3);
  set_mix(bench, {1.0, 0.1, kKeyIds}, {1.0, 0.1, kKeyIds});
  bench.reset(8);
  run(bench, 1, false);
  end_phase(bench, "power-up reset", true);
}

// FIPS-197 appendix C.3 through every requester, both directions and the internal key
void test_known_answer(Bench& bench) {
  Key key{};
  for (unsigned k = 0; k < 32; k++) key[k] = uint8_t(k);
  Block plain{};
  for (unsigned k = 0; k < 16; k++) plain[k] = uint8_t(0x11 * k);
  const Block cipher = reference.run(key, false, plain);
  const uint8_t fips[16] = {0x8e, 0xa2, 0xb7, 0xca, 0x51, 0x67, 0x45, 0xbf,
                            0xea, 0xfc, 0x49, 0x90, 0x4b, 0x49, 0x60, 0x89};
  check(std::equal(cipher.begin(), cipher.end(), fips), "OpenSSL agrees with FIPS-197 C.3");

  begin_phase(bench, 5);
  set_mix(bench, {}, {});
  bench.table_.set_data(5, key);
  bench.table_.internal = key;

  auto make = [&](unsigned bytes, unsigned sel, bool internal, const Block& block, unsigned tag) {
    Op op;
    op.keyid = 5;
    op.key_sel = sel;
    op.internal = internal;
    op.tag = tag;
    for (unsigned b = 0; b < bytes; b += 16) {
      op.data.insert(op.data.end(), block.begin(), block.end());
    }
    return op;
  };
  for (unsigned i = 0; i < DataPorts::kRequesters; i++) {
    bench.data().queue(i, make(DataPorts::kBytes, kEnc, false, plain, 1));
    bench.data().queue(i, make(DataPorts::kBytes, kDec, false, cipher, 2));
    bench.data().queue(i, make(DataPorts::kBytes, kDec, true, plain, 3));
  }
  for (unsigned i = 0; i < MaskPorts::kRequesters; i++) {
    bench.mask().queue(i, make(MaskPorts::kBytes, kEnc, false, plain, 1));
    bench.mask().queue(i, make(MaskPorts::kBytes, kDec, false, cipher, 2));
    bench.mask().queue(i, make(MaskPorts::kBytes, kDec, true, plain, 3));
  }
  end_phase(bench, "FIPS-197 C.3", true);
}

// One requester at a time, an operation every clock, keys changing underneath
void test_single(Bench& bench) {
  for (unsigned i = 0; i < DataPorts::kRequesters; i++) {
    begin_phase(bench, 100 + i);
    set_mix(bench, {}, {});
    bench.data().mix[i] = {1.0, 0.1, kKeyIds};
    run(bench, 400, true);
    end_phase(bench, std::string("alone ") + DataPorts::kNames[i], false);
  }
  for (unsigned i = 0; i < MaskPorts::kRequesters; i++) {
    begin_phase(bench, 200 + i);
    set_mix(bench, {}, {});
    bench.mask().mix[i] = {1.0, 0.1, kKeyIds};
    run(bench, 400, true);
    end_phase(bench, std::string("alone ") + MaskPorts::kNames[i], false);
  }
}

// Every requester active, at a load where the groups are oversubscribed
void test_shared(Bench& bench, const std::string& name, uint64_t seed, double load,
                 double internal, unsigned keyids, unsigned cycles) {
  begin_phase(bench, seed);
  set_mix(bench, {load, internal, keyids}, {load, internal, keyids});
  run(bench, cycles, true, keyids);
  end_phase(bench, name, true);
}

// Reset in the middle of traffic, with requests in the first cycle after it
void test_reset_traffic(Bench& bench) {
  const unsigned lengths[] = {1, 2, 5};
  for (unsigned n = 0; n < 3; n++) {
    begin_phase(bench, 300 + n);
    set_mix(bench, {0.5, 0.1, kKeyIds}, {0.5, 0.1, kKeyIds});
    run(bench, 500 + 7 * n, true);
    set_mix(bench, {1.0, 0.1, kKeyIds}, {1.0, 0.1, kKeyIds});
    bench.reset(lengths[n]);
    run(bench, 1, false);
    set_mix(bench, {0.5, 0.1, kKeyIds}, {0.5, 0.1, kKeyIds});
    run(bench, 500, true);
    end_phase(bench, "reset " + std::to_string(lengths[n]) + " cycle", true);
  }
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->assertOn(true);
  context->fatalOnError(false);

  test_key_expansion();

  Bench bench(context.get());
  bench.seed(11);
  bench.fill_table();

  test_reset_start(bench);
  test_known_answer(bench);
  bench.fill_table();
  test_single(bench);
  test_shared(bench, "shared 30%", 400, 0.3, 0.1, kKeyIds, 20000);
  test_shared(bench, "shared internal", 401, 0.3, 0.5, kKeyIds, 4000);
  test_shared(bench, "two key IDs", 402, 0.5, 0.1, 2, 4000);
  test_shared(bench, "saturated", 403, 1.0, 0.1, kKeyIds, 6000);
  test_reset_traffic(bench);
#if VM_COVERAGE
  context->coveragep()->write();
#endif

  std::printf("%u passed, %u failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
