// Unit testbench of sme_ghash against OpenSSL AES-256-GCM
#include "Vsme_ghash_tb.h"
#include "verilated.h"

#include <openssl/evp.h>

#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <random>
#include <string>
#include <vector>

namespace {

using Block = std::array<uint8_t, 16>;
using Line = std::array<uint8_t, 64>;
using Key = std::array<uint8_t, 32>;

constexpr int kLatency = 4;
constexpr int kPowers = 6;
constexpr int kTagBytes = 7;
constexpr int kKeyIds = 128;
constexpr int kMetaTagOffset = 57;
constexpr uint64_t kLineMask = (1ull << 34) - 1;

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

// OpenSSL calls, every failure is fatal
void die(const char* what) {
  std::printf("OpenSSL call failed: %s\n", what);
  std::exit(2);
}

Block aes_ecb(const Key& key, const Block& in) {
  Block out{};
  int len = 0;
  EVP_CIPHER_CTX* ctx = EVP_CIPHER_CTX_new();
  if (!ctx || EVP_EncryptInit_ex(ctx, EVP_aes_256_ecb(), nullptr, key.data(), nullptr) != 1 ||
      EVP_CIPHER_CTX_set_padding(ctx, 0) != 1 ||
      EVP_EncryptUpdate(ctx, out.data(), &len, in.data(), 16) != 1 || len != 16) {
    die("ECB");
  }
  EVP_CIPHER_CTX_free(ctx);
  return out;
}

// GCM encryption with a 12-byte IV, returning the full 16-byte tag
Block aes_gcm(const Key& key, const uint8_t* iv, const uint8_t* aad, int aad_len,
              const uint8_t* plain, int text_len, uint8_t* cipher) {
  Block tag{};
  int len = 0;
  EVP_CIPHER_CTX* ctx = EVP_CIPHER_CTX_new();
  if (!ctx || EVP_EncryptInit_ex(ctx, EVP_aes_256_gcm(), nullptr, nullptr, nullptr) != 1 ||
      EVP_CIPHER_CTX_ctrl(ctx, EVP_CTRL_GCM_SET_IVLEN, 12, nullptr) != 1 ||
      EVP_EncryptInit_ex(ctx, nullptr, nullptr, key.data(), iv) != 1) {
    die("GCM init");
  }
  if (aad_len > 0 && EVP_EncryptUpdate(ctx, nullptr, &len, aad, aad_len) != 1) die("GCM AAD");
  if (text_len > 0 &&
      (EVP_EncryptUpdate(ctx, cipher, &len, plain, text_len) != 1 || len != text_len)) {
    die("GCM text");
  }
  if (EVP_EncryptFinal_ex(ctx, cipher + text_len, &len) != 1 ||
      EVP_CIPHER_CTX_ctrl(ctx, EVP_CTRL_GCM_GET_TAG, 16, tag.data()) != 1) {
    die("GCM final");
  }
  EVP_CIPHER_CTX_free(ctx);
  return tag;
}

// GHASH of (aad, cipher) under key, obtained from OpenSSL alone. The plaintext that
// encrypts to the given ciphertext is the ciphertext XOR the pads, and the pads are
// the encryption of zeros. The tag XOR E(K, J0) is then the GHASH.
Block openssl_ghash(const Key& key, const uint8_t* iv, const uint8_t* aad, int aad_len,
                    const uint8_t* cipher, int text_len) {
  std::vector<uint8_t> zeros(text_len, 0), pads(text_len + 16), plain(text_len),
      again(text_len + 16);
  if (text_len > 0) {
    aes_gcm(key, iv, aad, aad_len, zeros.data(), text_len, pads.data());
    for (int i = 0; i < text_len; i++) plain[i] = cipher[i] ^ pads[i];
  }
  Block tag = aes_gcm(key, iv, aad, aad_len, plain.data(), text_len, again.data());
  if (text_len > 0 && std::memcmp(again.data(), cipher, text_len) != 0) die("ciphertext rebuild");
  Block j0{};
  std::memcpy(j0.data(), iv, 12);
  j0[15] = 1;
  Block mask = aes_ecb(key, j0);
  for (int i = 0; i < 16; i++) tag[i] ^= mask[i];
  return tag;
}

// Multiply in GF(2^128), GCM bit order
Block gf_mul(const Block& x, const Block& y) {
  Block z{}, v = y;
  for (int i = 0; i < 128; i++) {
    if ((x[i / 8] >> (7 - i % 8)) & 1) {
      for (int k = 0; k < 16; k++) z[k] ^= v[k];
    }
    bool carry = v[15] & 1;
    for (int k = 15; k > 0; k--) v[k] = (v[k] >> 1) | (v[k - 1] << 7);
    v[0] >>= 1;
    if (carry) v[0] ^= 0xe1;
  }
  return z;
}

struct KeyEntry {
  Key key;
  std::array<Block, kPowers> power;  // H^1 .. H^6
};

// H and its powers, with every power from H^2 up checked against OpenSSL: with a
// one-hot first AAD block the GHASH difference against an all-zero AAD is H^i alone.
KeyEntry make_key(std::mt19937_64& rng, unsigned seed) {
  KeyEntry entry;
  for (auto& b : entry.key) b = rng();
  entry.power[0] = aes_ecb(entry.key, Block{});
  for (int i = 1; i < kPowers; i++) entry.power[i] = gf_mul(entry.power[i - 1], entry.power[0]);

  uint8_t iv[12];
  for (auto& b : iv) b = rng();
  for (int i = 2; i <= kPowers; i++) {
    std::vector<uint8_t> one(16 * (i - 1), 0), zero(16 * (i - 1), 0);
    one[0] = 0x80;
    uint8_t unused[16];
    Block a = aes_gcm(entry.key, iv, one.data(), (int)one.size(), nullptr, 0, unused);
    Block b = aes_gcm(entry.key, iv, zero.data(), (int)zero.size(), nullptr, 0, unused);
    for (int k = 0; k < 16; k++) a[k] ^= b[k];
    check(a == entry.power[i - 1], "H power against OpenSSL", seed, 0);
  }
  return entry;
}

// One request as driven, and what must come back
struct Request {
  bool meta = false;
  uint8_t keyid = 0;
  bool internal = false;
  uint64_t line = 0;
  Line data{};
  uint64_t mask = 0;
  uint64_t expect = 0;
  uint8_t entry = 0;
};

struct Expected {
  uint64_t cycle;
  uint8_t entry;
  uint64_t tag;
  bool match;
  const char* kind;
};

uint64_t tag_value(const Block& b) {
  uint64_t v = 0;
  for (int k = 0; k < kTagBytes; k++) v |= uint64_t(b[k]) << (8 * k);
  return v;
}

void put_bytes(uint32_t* words, const uint8_t* bytes, int count) {
  for (int i = 0; i < count / 4; i++) {
    uint32_t w;
    std::memcpy(&w, bytes + 4 * i, 4);
    words[i] = w;
  }
}

enum class Fault { kNone, kText, kAad, kKeyId, kTag, kMetaTagField };

class Bench {
 public:
  Bench(unsigned seed, int lines) : seed_(seed), lines_(lines), rng_(seed) {
    dut_ = new Vsme_ghash_tb;
    for (int i = 0; i < kKeyIds; i++) table_[i] = make_key(rng_, seed_);
    internal_ = make_key(rng_, seed_);
  }
  ~Bench() {
    dut_->final();
    delete dut_;
  }

  void run() {
    idle_inputs();
    dut_->rst_n = 0;
    for (int i = 0; i < 4; i++) tick(false);
    dut_->rst_n = 1;

    // First cycle after reset, then random traffic with a reset in the middle
    directed();
    traffic(lines_ / 2, 8);
    reset_in_flight();
    traffic(lines_ / 2, 2);
    drain();
  }

 private:
  void idle_inputs() {
    dut_->req_valid = 0;
    dut_->req_meta = 0;
    dut_->req_keyid = 0;
    dut_->req_internal = 0;
    dut_->req_line = 0;
    dut_->req_mask = 0;
    dut_->req_expect = 0;
    dut_->req_entry = 0;
    for (int i = 0; i < 16; i++) dut_->req_data[i] = 0;
    for (int i = 0; i < 24; i++) dut_->hpow_data[i] = rng_();
  }

  // Key table model: the powers read at the address appear one cycle later, noise
  // in every other cycle
  void drive_hpow() {
    if (hpow_read_valid_) {
      uint8_t bytes[16 * kPowers];
      for (int i = 0; i < kPowers; i++) std::memcpy(bytes + 16 * i, hpow_read_[i].data(), 16);
      put_bytes(dut_->hpow_data.data(), bytes, sizeof(bytes));
    } else {
      for (int i = 0; i < 24; i++) dut_->hpow_data[i] = rng_();
    }
  }

  // One clock. Outputs are checked and the power read is sampled before the edge.
  void tick(bool checking = true) {
    drive_hpow();
    dut_->clk = 0;
    dut_->eval();
    if (checking) check_outputs();
    hpow_read_valid_ = dut_->hpow_valid;
    if (hpow_read_valid_) {
      hpow_read_ = dut_->hpow_internal ? internal_.power : table_[dut_->hpow_keyid].power;
    }
    reset_cycles_ = dut_->rst_n ? 0 : reset_cycles_ + 1;
    dut_->clk = 1;
    dut_->eval();
    cycle_++;
  }

  void check_outputs() {
    bool due = !pending_.empty() && pending_.front().cycle == cycle_;
    // The first edge in reset clears the pipeline, so a result may still show in the
    // first cycle of reset, never later
    if (!dut_->rst_n) {
      if (reset_cycles_ > 0) check(!dut_->rsp_valid, "no result in reset", seed_, cycle_);
      return;
    }
    if (!dut_->rsp_valid) {
      if (due) {
        check(false, "missing result", seed_, cycle_);
        pending_.pop_front();
      }
      return;
    }
    if (!due) {
      check(false, "unexpected result", seed_, cycle_);
      return;
    }
    Expected e = pending_.front();
    pending_.pop_front();
    bool ok = dut_->rsp_entry == e.entry && dut_->rsp_tag == e.tag && dut_->rsp_match == e.match;
    if (!ok && failed < 20) {
      std::printf("  %s entry %u/%u tag %014llx/%014llx match %u/%u\n", e.kind,
                  (unsigned)dut_->rsp_entry, e.entry, (unsigned long long)dut_->rsp_tag,
                  (unsigned long long)e.tag, (unsigned)dut_->rsp_match, e.match);
    }
    check(ok, e.kind, seed_, cycle_);
  }

  void drive(const Request& r) {
    dut_->req_valid = 1;
    dut_->req_meta = r.meta;
    dut_->req_keyid = r.keyid;
    dut_->req_internal = r.internal;
    dut_->req_line = r.line;
    put_bytes(dut_->req_data.data(), r.data.data(), 64);
    dut_->req_mask = r.mask;
    dut_->req_expect = r.expect;
    dut_->req_entry = r.entry;
  }

  // Builds a data line the way the tracker would see it, then applies one fault
  Request data_line(Fault fault, uint8_t keyid, uint64_t line, Expected& out) {
    const Key& key = table_[keyid].key;
    uint64_t index = rng_() & ((1u << 28) - 1);
    uint64_t major = rng_() & ((1ull << 58) - 1);
    uint64_t minor = rng_() & 63;

    // IV: index, major, minor, four zero bits, as one big-endian integer
    uint8_t iv[12] = {};
    uint64_t hi = (index << 4) | (major >> 54);
    uint64_t lo = (major << 10) | (minor << 4);
    for (int k = 0; k < 4; k++) iv[k] = hi >> (8 * (3 - k));
    for (int k = 0; k < 8; k++) iv[4 + k] = lo >> (8 * (7 - k));

    Line plain, cipher;
    for (auto& b : plain) b = rng_();
    uint8_t aad[16] = {};
    uint64_t address = line << 6;
    for (int k = 0; k < 8; k++) aad[k] = address >> (8 * (7 - k));
    aad[8] = keyid;
    uint8_t cipher_tag[80];
    Block tag = aes_gcm(key, iv, aad, 16, plain.data(), 64, cipher_tag);
    std::memcpy(cipher.data(), cipher_tag, 64);

    Block j0{};
    std::memcpy(j0.data(), iv, 12);
    j0[15] = 1;
    Block mask = aes_ecb(key, j0);

    Request r;
    r.keyid = keyid;
    r.line = line;
    r.data = cipher;
    r.mask = tag_value(mask);
    r.expect = tag_value(tag);
    r.entry = rng_();

    switch (fault) {
      case Fault::kText: {
        int bit = rng_() % 512;
        r.data[bit / 8] ^= 1 << (bit % 8);
        break;
      }
      case Fault::kAad:
        r.line ^= 1ull << (rng_() % 34);
        break;
      case Fault::kKeyId:
        r.keyid ^= 1 << (rng_() % 7);
        break;
      case Fault::kTag:
        r.expect ^= 1ull << (rng_() % 56);
        break;
      default:
        break;
    }

    // Expected tag of what the unit is given, from OpenSSL
    uint64_t computed = r.expect;
    if (fault == Fault::kNone || fault == Fault::kTag) {
      computed = tag_value(tag);
    } else {
      uint8_t faulty_aad[16] = {};
      uint64_t faulty_address = r.line << 6;
      for (int k = 0; k < 8; k++) faulty_aad[k] = faulty_address >> (8 * (7 - k));
      faulty_aad[8] = r.keyid;
      Block hash = openssl_ghash(table_[r.keyid].key, iv, faulty_aad, 16, r.data.data(), 64);
      computed = tag_value(hash) ^ r.mask;
    }
    out.tag = computed;
    out.match = computed == r.expect;
    if (fault != Fault::kNone && out.match) die("fault left the tag unchanged");
    out.kind = fault == Fault::kNone   ? "data line"
               : fault == Fault::kText ? "data line, ciphertext bit flip"
               : fault == Fault::kAad  ? "data line, address bit flip"
               : fault == Fault::kKeyId ? "data line, key ID bit flip"
                                        : "data line, tag bit flip";
    return r;
  }

  // A counter line or tree node: AAD only, tag field zeroed, under the internal key
  Request meta_line(Fault fault, Expected& out) {
    // IV: line address bits 39 to 6, version in the parent, six zero bits
    uint64_t line = rng_() & kLineMask;
    uint64_t version = rng_() & ((1ull << 56) - 1);
    uint8_t iv[12] = {};
    uint64_t hi = line >> 2;
    uint64_t lo = (line << 62) | (version << 6);
    for (int k = 0; k < 4; k++) iv[k] = hi >> (8 * (3 - k));
    for (int k = 0; k < 8; k++) iv[4 + k] = lo >> (8 * (7 - k));

    Line content;
    for (auto& b : content) b = rng_();
    for (int k = kMetaTagOffset; k < 64; k++) content[k] = 0;
    uint8_t unused[16];
    Block tag = aes_gcm(internal_.key, iv, content.data(), 64, nullptr, 0, unused);
    Block j0{};
    std::memcpy(j0.data(), iv, 12);
    j0[15] = 1;
    Block mask = aes_ecb(internal_.key, j0);

    Request r;
    r.meta = true;
    r.internal = true;
    r.keyid = rng_();
    r.line = line;
    r.data = content;
    r.mask = tag_value(mask);
    r.expect = tag_value(tag);
    r.entry = rng_();

    // The stored tag sits in the tag field, and the unit must ignore it
    for (int k = 0; k < kTagBytes; k++) r.data[kMetaTagOffset + k] = tag[k];

    uint64_t computed = tag_value(tag);
    switch (fault) {
      case Fault::kText: {
        int bit = rng_() % (kMetaTagOffset * 8);
        r.data[bit / 8] ^= 1 << (bit % 8);
        Line faulty = r.data;
        for (int k = kMetaTagOffset; k < 64; k++) faulty[k] = 0;
        Block hash = openssl_ghash(internal_.key, iv, faulty.data(), 64, nullptr, 0);
        computed = tag_value(hash) ^ r.mask;
        break;
      }
      case Fault::kTag:
        r.expect ^= 1ull << (rng_() % 56);
        break;
      case Fault::kMetaTagField:
        r.data[kMetaTagOffset + rng_() % kTagBytes] ^= 1 << (rng_() % 8);
        break;
      default:
        break;
    }
    out.tag = computed;
    out.match = computed == r.expect;
    if ((fault == Fault::kText || fault == Fault::kTag) && out.match) {
      die("fault left the tag unchanged");
    }
    out.kind = fault == Fault::kNone           ? "metadata line"
               : fault == Fault::kText         ? "metadata line, content bit flip"
               : fault == Fault::kMetaTagField ? "metadata line, tag field ignored"
                                               : "metadata line, tag bit flip";
    return r;
  }

  Request random_line(Expected& out) {
    unsigned pick = rng_() % 100;
    if (pick < 55) {
      Fault fault = pick < 35   ? Fault::kNone
                    : pick < 40 ? Fault::kText
                    : pick < 45 ? Fault::kAad
                    : pick < 50 ? Fault::kKeyId
                                : Fault::kTag;
      uint8_t keyid = rng_() % kKeyIds;
      uint64_t line = rng_() & kLineMask;
      return data_line(fault, keyid, line, out);
    }
    Fault fault = pick < 80 ? Fault::kNone
                  : pick < 88 ? Fault::kText
                  : pick < 94 ? Fault::kTag
                              : Fault::kMetaTagField;
    return meta_line(fault, out);
  }

  void issue(const Request& r, Expected e) {
    drive(r);
    e.cycle = cycle_ + kLatency;
    e.entry = r.entry;
    pending_.push_back(e);
    tick();
    dut_->req_valid = 0;
  }

  void traffic(int count, int gap_one_in) {
    for (int n = 0; n < count; n++) {
      // Key updates between lines, which the next reads must see
      if (rng_() % 64 == 0) table_[rng_() % kKeyIds] = make_key(rng_, seed_);
      Expected e{};
      Request r = random_line(e);
      issue(r, e);
      while (rng_() % gap_one_in == 0) {
        if (rng_() % 2) randomize_idle_request();
        tick();
      }
    }
  }

  // Fields other than valid carry noise while idle
  void randomize_idle_request() {
    dut_->req_meta = rng_();
    dut_->req_keyid = rng_();
    dut_->req_internal = rng_();
    dut_->req_line = rng_() & kLineMask;
    for (int i = 0; i < 16; i++) dut_->req_data[i] = rng_();
  }

  void directed() {
    Expected e{};

    // Corner key IDs and addresses, the all-zero line, back to back
    Request r = data_line(Fault::kNone, 0, 0, e);
    issue(r, e);
    r = data_line(Fault::kNone, kKeyIds - 1, kLineMask, e);
    issue(r, e);
    r = meta_line(Fault::kNone, e);
    issue(r, e);
    r = data_line(Fault::kNone, kKeyIds - 1, 0, e);
    issue(r, e);
  }

  // Lines in flight when reset is asserted are dropped; a line in the first cycle
  // after reset goes through normally.
  void reset_in_flight() {
    for (int n = 0; n < 3; n++) {
      Expected e{};
      Request r = random_line(e);
      issue(r, e);
    }
    pending_.clear();
    dut_->rst_n = 0;
    Expected e{};
    Request r = random_line(e);
    drive(r);
    for (int i = 0; i < 3; i++) tick();
    dut_->req_valid = 0;
    for (int i = 0; i < 2; i++) tick();
    dut_->rst_n = 1;
    r = random_line(e);
    issue(r, e);
  }

  void drain() {
    for (int i = 0; i < kLatency + 4; i++) tick();
    check(pending_.empty(), "all results returned", seed_, cycle_);
  }

  unsigned seed_;
  int lines_;
  std::mt19937_64 rng_;
  Vsme_ghash_tb* dut_;
  std::array<KeyEntry, kKeyIds> table_;
  KeyEntry internal_;
  std::deque<Expected> pending_;
  uint64_t cycle_ = 0;
  int reset_cycles_ = 0;
  bool hpow_read_valid_ = false;
  std::array<Block, kPowers> hpow_read_{};
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  unsigned seed = 1;
  int lines = 20000;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) seed = std::stoul(arg.substr(6));
    if (arg.rfind("+lines=", 0) == 0) lines = std::stoi(arg.substr(7));
  }
  {
    Bench bench(seed, lines);
    bench.run();
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 && passed > 0 ? 0 : 1;
}
