// Unit testbench of sme_ghash against OpenSSL AES-256-GCM
#include "Vsme_ghash_tb.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

#include <openssl/evp.h>

#include <algorithm>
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

constexpr int kLatency = 6;
constexpr int kClients = 4;
// Every client ahead in the round robin may hold the offer for three cycles
constexpr int kWaitMax = 3 * kClients + 1;
const char* const kClientName[kClients] = {"trk_rd", "trk_wr", "meta", "rekey"};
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

// Fields of the packed client arrays
void put_field(uint32_t* words, unsigned lsb, unsigned width, uint64_t value) {
  for (unsigned i = 0; i < width; i++) {
    unsigned bit = lsb + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1) {
      words[bit / 32] |= mask;
    } else {
      words[bit / 32] &= ~mask;
    }
  }
}

uint64_t get_field(const uint32_t* words, unsigned lsb, unsigned width) {
  uint64_t value = 0;
  for (unsigned i = 0; i < width; i++) {
    unsigned bit = lsb + i;
    value |= uint64_t((words[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return value;
}

template <typename T>
void put_scalar(T& word, unsigned lsb, unsigned width, uint64_t value) {
  T mask = T(((uint64_t{1} << width) - 1) << lsb);
  word = T((word & ~mask) | (T(value << lsb) & mask));
}

template <typename T>
uint64_t get_scalar(T word, unsigned lsb, unsigned width) {
  return (uint64_t(word) >> lsb) & ((uint64_t{1} << width) - 1);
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
#if VM_COVERAGE
    Verilated::threadContextp()->coveragep()->write();
#endif
    dut_->final();
    delete dut_;
  }

  void run() {
    for (int c = 0; c < kClients; c++) idle_client(c);
    dut_->rst_n = 0;
    for (int i = 0; i < 4; i++) tick();
    dut_->rst_n = 1;

    // First cycle after reset, light and heavy random traffic on all four clients, every
    // client requesting every clock, and a reset in the middle
    directed();
    traffic(lines_ / 4, {30, 30, 30, 30});
    traffic(lines_ / 4, {90, 70, 60, 80});
    saturate(2000);
    reset_in_flight();
    traffic(lines_ / 2, {60, 60, 60, 60});
    drain();

    for (int c = 0; c < kClients; c++) {
      std::printf("%s: %llu results, longest wait %d cycles\n", kClientName[c],
                  (unsigned long long)results_[c], longest_wait_[c]);
      check(results_[c] > 0, "every client got results", seed_, cycle_);
      check(longest_wait_[c] <= kWaitMax, "wait within the age bound", seed_, cycle_);
    }
  }

 private:
  struct Client {
    bool active = false;
    Request request;
    Expected expected{};
    int wait = 0;
  };

  void idle_client(int c) {
    clients_[c].active = false;
    put_scalar(dut_->req_valid, c, 1, 0);
    randomize_fields(c);
  }

  // Fields other than valid carry noise while idle
  void randomize_fields(int c) {
    Request noise;
    noise.meta = rng_() & 1;
    noise.keyid = rng_() % kKeyIds;
    noise.internal = rng_() & 1;
    noise.line = rng_() & kLineMask;
    for (auto& b : noise.data) b = rng_();
    noise.mask = rng_() & ((1ull << 56) - 1);
    noise.expect = rng_() & ((1ull << 56) - 1);
    noise.entry = rng_();
    put_request(c, noise);
  }

  void put_request(int c, const Request& r) {
    put_scalar(dut_->req_meta, c, 1, r.meta);
    put_scalar(dut_->req_keyid, 7 * c, 7, r.keyid);
    put_scalar(dut_->req_internal, c, 1, r.internal);
    put_field(dut_->req_line.data(), 34 * c, 34, r.line);
    put_bytes(dut_->req_data.data() + 16 * c, r.data.data(), 64);
    put_field(dut_->req_mask.data(), 56 * c, 56, r.mask);
    put_field(dut_->req_expect.data(), 56 * c, 56, r.expect);
    put_scalar(dut_->req_entry, 8 * c, 8, r.entry);
  }

  void start(int c) {
    Client& client = clients_[c];
    client.request = random_line(client.expected);
    client.active = true;
    client.wait = 0;
    put_request(c, client.request);
    put_scalar(dut_->req_valid, c, 1, 1);
  }

  // Key table model: the powers read at the address appear two cycles later, noise
  // in every other cycle
  void drive_hpow() {
    if (hpow_out_valid_) {
      uint8_t bytes[16 * kPowers];
      for (int i = 0; i < kPowers; i++) std::memcpy(bytes + 16 * i, hpow_out_[i].data(), 16);
      put_bytes(dut_->hpow_data.data(), bytes, sizeof(bytes));
    } else {
      for (int i = 0; i < 24; i++) dut_->hpow_data[i] = rng_();
    }
  }

  // One clock. Outputs and grants are checked and the power read is sampled before the edge.
  void tick() {
    drive_hpow();
    dut_->clk = 0;
    dut_->eval();
    check_outputs();
    take_grants();
    hpow_out_valid_ = hpow_read_valid_;
    hpow_out_ = hpow_read_;
    hpow_read_valid_ = dut_->hpow_valid;
    if (hpow_read_valid_) {
      hpow_read_ = dut_->hpow_internal ? internal_.power : table_[dut_->hpow_keyid].power;
    }
    reset_cycles_ = dut_->rst_n ? 0 : reset_cycles_ + 1;
    dut_->clk = 1;
    dut_->eval();
    cycle_++;

    // A granted request leaves after the edge that took it
    for (int c = 0; c < kClients; c++) {
      if (granted_[c]) idle_client(c);
    }
  }

  void take_grants() {
    unsigned grants = 0;
    bool waited = false;
    granted_.fill(false);
    for (int c = 0; c < kClients; c++) waited |= clients_[c].active && clients_[c].wait > 0;
    for (int c = 0; c < kClients; c++) {
      bool ready = get_scalar(dut_->req_ready, c, 1);
      Client& client = clients_[c];
      if (!dut_->rst_n) {
        check(!ready, "no grant in reset", seed_, cycle_);
        continue;
      }
      // A ready is an offer made a cycle ahead, so it may come without a request
      if (!client.active) continue;
      if (!ready) {
        client.wait++;
        continue;
      }
      grants++;
      longest_wait_[c] = std::max(longest_wait_[c], client.wait);
      Expected e = client.expected;
      e.cycle = cycle_ + kLatency;
      e.entry = client.request.entry;
      pending_[c].push_back(e);
      granted_[c] = true;
    }
    check(grants <= 1, "one grant per clock", seed_, cycle_);
    // The offer is a cycle late, so a new request may wait one cycle, but with a request
    // that has already waited some request is granted
    if (dut_->rst_n && waited) check(grants == 1, "a waiting request is granted", seed_, cycle_);
  }

  void check_outputs() {
    for (int c = 0; c < kClients; c++) {
      std::deque<Expected>& pending = pending_[c];
      bool valid = get_scalar(dut_->rsp_valid, c, 1);
      bool due = !pending.empty() && pending.front().cycle == cycle_;
      if (!dut_->rst_n) {
        check(!valid, "no result in reset", seed_, cycle_);
        continue;
      }
      if (!valid) {
        if (due) {
          check(false, "missing result", seed_, cycle_);
          pending.pop_front();
        }
        continue;
      }
      if (!due) {
        check(false, "unexpected result", seed_, cycle_);
        continue;
      }
      Expected e = pending.front();
      pending.pop_front();
      uint64_t entry = get_scalar(dut_->rsp_entry, 8 * c, 8);
      uint64_t tag = get_field(dut_->rsp_tag.data(), 56 * c, 56);
      bool match = get_scalar(dut_->rsp_match, c, 1);
      bool ok = entry == e.entry && tag == e.tag && match == e.match;
      if (!ok && failed < 20) {
        std::printf("  %s %s entry %u/%u tag %014llx/%014llx match %u/%u\n", kClientName[c],
                    e.kind, (unsigned)entry, e.entry, (unsigned long long)tag,
                    (unsigned long long)e.tag, (unsigned)match, e.match);
      }
      check(ok, e.kind, seed_, cycle_);
      results_[c]++;
    }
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

  // Random traffic, each idle client starting a request with its own percentage per
  // clock. Now and then every client is let idle and a key changes once every line in
  // flight has returned, as the key table's drain does, and later reads must see it.
  void traffic(int count, std::array<unsigned, kClients> load) {
    int started = 0;
    bool quiesce = false;
    while (started < count) {
      if (!quiesce && rng_() % 128 == 0) quiesce = true;
      bool any_active = false;
      for (int c = 0; c < kClients; c++) any_active |= clients_[c].active || !pending_[c].empty();
      if (quiesce && !any_active) {
        table_[rng_() % kKeyIds] = make_key(rng_, seed_);
        quiesce = false;
      }
      for (int c = 0; c < kClients; c++) {
        if (!quiesce && !clients_[c].active && rng_() % 100 < load[c]) {
          start(c);
          started++;
        }
      }
      tick();
    }
  }

  // Every client asks again in the clock after its grant, so the lower ones only get
  // through on age
  void saturate(int cycles) {
    for (int n = 0; n < cycles; n++) {
      for (int c = 0; c < kClients; c++) {
        if (!clients_[c].active) start(c);
      }
      tick();
    }
  }

  // Corner key IDs and addresses on each client, all asking in one clock
  void directed() {
    for (int c = 0; c < kClients; c++) {
      Client& client = clients_[c];
      switch (c) {
        case 0:
          client.request = data_line(Fault::kNone, 0, 0, client.expected);
          break;
        case 1:
          client.request = data_line(Fault::kNone, kKeyIds - 1, kLineMask, client.expected);
          break;
        case 2:
          client.request = meta_line(Fault::kNone, client.expected);
          break;
        default:
          client.request = data_line(Fault::kNone, kKeyIds - 1, 0, client.expected);
          break;
      }
      client.active = true;
      client.wait = 0;
      put_request(c, client.request);
      put_scalar(dut_->req_valid, c, 1, 1);
    }
    for (int i = 0; i < 8; i++) tick();
  }

  // Lines in flight when reset is asserted are dropped; requests in the first cycle
  // after reset go through normally.
  void reset_in_flight() {
    for (int n = 0; n < 3; n++) {
      for (int c = 0; c < kClients; c++) {
        if (!clients_[c].active) start(c);
      }
      tick();
    }
    for (int c = 0; c < kClients; c++) pending_[c].clear();
    dut_->rst_n = 0;
    for (int i = 0; i < 3; i++) tick();
    for (int c = 0; c < kClients; c++) idle_client(c);
    for (int i = 0; i < 2; i++) tick();
    dut_->rst_n = 1;
    for (int c = 0; c < kClients; c++) start(c);
    tick();
  }

  void drain() {
    for (int i = 0; i < 4 * kWaitMax && !all_idle(); i++) tick();
    for (int i = 0; i < kLatency + 4; i++) tick();
    bool empty = true;
    for (int c = 0; c < kClients; c++) empty &= pending_[c].empty() && !clients_[c].active;
    check(empty, "all results returned", seed_, cycle_);
  }

  bool all_idle() const {
    for (int c = 0; c < kClients; c++) {
      if (clients_[c].active) return false;
    }
    return true;
  }

  unsigned seed_;
  int lines_;
  std::mt19937_64 rng_;
  Vsme_ghash_tb* dut_;
  std::array<KeyEntry, kKeyIds> table_;
  KeyEntry internal_;
  std::array<Client, kClients> clients_;
  std::array<bool, kClients> granted_{};
  std::array<std::deque<Expected>, kClients> pending_;
  std::array<uint64_t, kClients> results_{};
  std::array<int, kClients> longest_wait_{};
  uint64_t cycle_ = 0;
  int reset_cycles_ = 0;
  bool hpow_read_valid_ = false;
  std::array<Block, kPowers> hpow_read_{};
  bool hpow_out_valid_ = false;
  std::array<Block, kPowers> hpow_out_{};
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
