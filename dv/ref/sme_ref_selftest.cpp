// Reference model self-test against OpenSSL and hand-built encodings
#include <openssl/evp.h>

#include <cstdio>
#include <cstring>
#include <random>
#include <string>
#include <vector>

#include "sme_ref.h"

using namespace sme_ref;

namespace {

int passed = 0;
int failed = 0;

void expect(bool ok, const std::string& what) {
  if (ok) {
    passed++;
  } else {
    failed++;
    std::printf("FAIL %s\n", what.c_str());
  }
}

std::vector<uint8_t> from_hex(const char* text) {
  std::vector<uint8_t> bytes;
  for (size_t k = 0; text[k] && text[k + 1]; k += 2) {
    unsigned value;
    std::sscanf(text + k, "%2x", &value);
    bytes.push_back(static_cast<uint8_t>(value));
  }
  return bytes;
}

Key random_key(std::mt19937_64& rng) {
  Key key;
  for (auto& byte : key) byte = static_cast<uint8_t>(rng());
  return key;
}

Line random_line(std::mt19937_64& rng) {
  Line line;
  for (auto& byte : line) byte = static_cast<uint8_t>(rng());
  return line;
}

// Independent OpenSSL calls

Line evp_xts(const Key& data_key, const Key& tweak_key, uint64_t addr, const Line& in, int encrypt) {
  uint8_t key[64];
  std::memcpy(key, data_key.data(), 32);
  std::memcpy(key + 32, tweak_key.data(), 32);
  uint8_t iv[16] = {};
  for (int bit = 0; bit < 40; bit++)
    if ((addr >> bit) & 1) iv[bit / 8] |= static_cast<uint8_t>(1 << (bit % 8));
  Line out{};
  int length = 0;
  EVP_CIPHER_CTX* context = EVP_CIPHER_CTX_new();
  bool ok = EVP_CipherInit_ex(context, EVP_aes_256_xts(), nullptr, key, iv, encrypt) == 1 &&
            EVP_CipherUpdate(context, out.data(), &length, in.data(), 64) == 1;
  EVP_CIPHER_CTX_free(context);
  expect(ok, "EVP XTS call");
  return out;
}

std::vector<uint8_t> evp_gcm(const uint8_t* key, const std::vector<uint8_t>& iv, const std::vector<uint8_t>& aad,
                             const std::vector<uint8_t>& plain, std::vector<uint8_t>& tag) {
  std::vector<uint8_t> cipher(plain.size());
  tag.assign(16, 0);
  int length = 0;
  EVP_CIPHER_CTX* context = EVP_CIPHER_CTX_new();
  EVP_EncryptInit_ex(context, EVP_aes_256_gcm(), nullptr, nullptr, nullptr);
  EVP_CIPHER_CTX_ctrl(context, EVP_CTRL_GCM_SET_IVLEN, static_cast<int>(iv.size()), nullptr);
  EVP_EncryptInit_ex(context, nullptr, nullptr, key, iv.data());
  if (!aad.empty()) EVP_EncryptUpdate(context, nullptr, &length, aad.data(), static_cast<int>(aad.size()));
  if (!plain.empty()) EVP_EncryptUpdate(context, cipher.data(), &length, plain.data(), static_cast<int>(plain.size()));
  uint8_t scratch[16];
  EVP_EncryptFinal_ex(context, scratch, &length);
  EVP_CIPHER_CTX_ctrl(context, EVP_CTRL_GCM_GET_TAG, 16, tag.data());
  EVP_CIPHER_CTX_free(context);
  return cipher;
}

uint64_t first7(const std::vector<uint8_t>& tag) {
  uint64_t value = 0;
  for (int k = 6; k >= 0; k--) value = (value << 8) | tag[k];
  return value;
}

// A bit string, most significant bit first, packed into bytes
std::vector<uint8_t> pack_msb_first(const std::vector<std::pair<uint64_t, unsigned>>& fields) {
  std::vector<int> bits;
  for (auto& [value, width] : fields)
    for (int k = static_cast<int>(width) - 1; k >= 0; k--) bits.push_back(static_cast<int>((value >> k) & 1));
  std::vector<uint8_t> bytes(bits.size() / 8, 0);
  for (size_t k = 0; k < bits.size(); k++)
    if (bits[k]) bytes[k / 8] |= static_cast<uint8_t>(0x80 >> (k % 8));
  return bytes;
}

// XTS

void test_xts(std::mt19937_64& rng) {
  for (int round = 0; round < 200; round++) {
    Key data_key = random_key(rng);
    Key tweak_key = random_key(rng);
    uint64_t addr = (rng() & kAddrMask) & ~uint64_t{63};
    if (round == 0) addr = 0;
    if (round == 1) addr = kAddrMask & ~uint64_t{63};
    Line plain = random_line(rng);
    Line cipher = xts_encrypt(data_key, tweak_key, addr, plain);
    expect(cipher == evp_xts(data_key, tweak_key, addr, plain, 1), "XTS encrypt matches EVP_aes_256_xts");
    expect(xts_decrypt(data_key, tweak_key, addr, cipher) == plain, "XTS decrypt inverts encrypt");
    expect(xts_encrypt(data_key, tweak_key, addr + 64, plain) != cipher, "XTS tweak depends on the address");
    expect(xts_encrypt(data_key, tweak_key, addr | 17, plain) == cipher, "XTS tweak uses the line address");
  }

  // block 0 by hand: C = E(K1, P xor T) xor T, T = E(K2, address little-endian)
  Key data_key = random_key(rng);
  Key tweak_key = random_key(rng);
  uint64_t addr = 0x12'3456'7880;
  Line plain = random_line(rng);
  uint8_t address[16] = {0x80, 0x78, 0x56, 0x34, 0x12};
  uint8_t tweak[16], block[16];
  int length = 0;
  EVP_CIPHER_CTX* context = EVP_CIPHER_CTX_new();
  EVP_EncryptInit_ex(context, EVP_aes_256_ecb(), nullptr, tweak_key.data(), nullptr);
  EVP_CIPHER_CTX_set_padding(context, 0);
  EVP_EncryptUpdate(context, tweak, &length, address, 16);
  EVP_EncryptInit_ex(context, EVP_aes_256_ecb(), nullptr, data_key.data(), nullptr);
  EVP_CIPHER_CTX_set_padding(context, 0);
  for (int k = 0; k < 16; k++) block[k] = plain[k] ^ tweak[k];
  EVP_EncryptUpdate(context, block, &length, block, 16);
  EVP_CIPHER_CTX_free(context);
  Line cipher = xts_encrypt(data_key, tweak_key, addr, plain);
  bool same = true;
  for (int k = 0; k < 16; k++) same &= cipher[k] == (block[k] ^ tweak[k]);
  expect(same, "XTS block 0 matches the hand-built tweak encoding");

  // equal halves go through the block path; OpenSSL still decrypts them
  for (int round = 0; round < 20; round++) {
    Key key = round == 0 ? Key{} : random_key(rng);
    uint64_t line_addr = (rng() & kAddrMask) & ~uint64_t{63};
    Line text = random_line(rng);
    Line sealed = xts_encrypt(key, key, line_addr, text);
    expect(evp_xts(key, key, line_addr, sealed, 0) == text, "XTS with equal key halves decrypts in EVP");
    expect(xts_decrypt(key, key, line_addr, sealed) == text, "XTS with equal key halves round trip");
  }
}

// GCM

void test_gcm_known_answers() {
  // AES-256 GCM reference cases: all-zero key and IV, empty message; and the 64-byte message case
  Key zero{};
  uint64_t tag = gcm_encrypt(zero, Iv{}, nullptr, 0, nullptr, nullptr);
  expect(tag == first7(from_hex("530f8afbc74536b9a963b4f1c4cb738b")), "GCM known answer, empty message");

  Key key;
  auto key_bytes = from_hex("feffe9928665731c6d6a8f9467308308feffe9928665731c6d6a8f9467308308");
  std::memcpy(key.data(), key_bytes.data(), 32);
  Iv iv;
  auto iv_bytes = from_hex("cafebabefacedbaddecaf888");
  std::memcpy(iv.data(), iv_bytes.data(), 12);
  Line plain, cipher;
  auto plain_bytes = from_hex(
      "d9313225f88406e5a55909c5aff5269a86a7a9531534f7da2e4c303d8a318a72"
      "1c3c0c95956809532fcf0e2449a6b525b16aedf5aa0de657ba637b391aafd255");
  std::memcpy(plain.data(), plain_bytes.data(), 64);
  tag = gcm_encrypt(key, iv, nullptr, 0, &plain, &cipher);
  auto cipher_bytes = from_hex(
      "522dc1f099567d07f47f37a32a84427d643a8cdcbfe5c0c97598a2bd2555d1aa"
      "8cb08e48590dbb3da7b08b1056828838c5f61e6393ba7a0abcc9f662898015ad");
  expect(std::memcmp(cipher.data(), cipher_bytes.data(), 64) == 0, "GCM known answer, 64-byte ciphertext");
  expect(tag == first7(from_hex("b094dac5d93471bdec1a502270e3cc6c")), "GCM known answer, tag cut to 56 bits");
  Line opened;
  expect(gcm_decrypt(key, iv, nullptr, 0, &cipher, tag, &opened) && opened == plain, "GCM open with 56-bit tag");
  expect(!gcm_decrypt(key, iv, nullptr, 0, &cipher, tag ^ (uint64_t{1} << 55), &opened), "GCM rejects a bad tag");
}

void test_gcm_data(std::mt19937_64& rng) {
  // IV and AAD encodings against hand-built bit strings
  uint32_t index = 0x0ABCDEF1;
  uint64_t major = 0x0200'0000'0000'0001ull & ((uint64_t{1} << 58) - 1);
  unsigned minor = 0x2A;
  auto iv_expected = pack_msb_first({{index, 28}, {major, 58}, {minor, 6}, {0, 4}});
  Iv iv = gcm_data_iv(index, major, minor);
  expect(std::memcmp(iv.data(), iv_expected.data(), 12) == 0, "GCM data IV layout");
  expect(iv[0] == 0xAB, "GCM data IV byte 0 holds index bits 27 to 20");

  uint64_t addr = 0x0F'1234'5640;
  auto aad_expected = pack_msb_first({{addr, 64}, {0x55, 8}, {0, 56}});
  Aad aad = gcm_data_aad(addr, 0x55);
  expect(std::memcmp(aad.data(), aad_expected.data(), 16) == 0, "GCM data AAD layout");

  // sealing a line in a region against EVP directly
  RegionMap region{0x04'0000'0000, 4 * kGiB, 0x01'0000'0000};
  GcmState state;
  state.reset(region);
  for (int round = 0; round < 50; round++) {
    Key key = random_key(rng);
    unsigned keyid = static_cast<unsigned>(rng() % 128);
    uint64_t line_addr = region.prot_base + (rng() % (region.prot_size / 64)) * 64;
    GcmState::Counter counter{rng() & ((uint64_t{1} << 58) - 1), static_cast<unsigned>(rng() % 64)};
    Line plain = random_line(rng);
    Line cipher = state.seal(line_addr, keyid, key, counter, plain);

    uint32_t line_index = static_cast<uint32_t>((line_addr - region.prot_base) >> 6);
    auto iv_bytes = pack_msb_first({{line_index, 28}, {counter.major, 58}, {counter.minor, 6}, {0, 4}});
    auto aad_bytes = pack_msb_first({{line_addr, 64}, {keyid, 8}, {0, 56}});
    std::vector<uint8_t> tag;
    auto reference = evp_gcm(key.data(), iv_bytes, aad_bytes, std::vector<uint8_t>(plain.begin(), plain.end()), tag);
    expect(std::memcmp(cipher.data(), reference.data(), 64) == 0, "GCM data line ciphertext matches EVP");
    MacSlot slot = state.slot(line_addr);
    expect(slot.tag == first7(tag) && slot.keyid == keyid && !slot.reserved, "GCM MAC slot holds tag and key ID");
    GcmState::Counter stored = state.counter(line_addr);
    expect(stored.major == counter.major && stored.minor == counter.minor, "GCM counter recorded");

    Line opened;
    expect(gcm_open(region, line_addr, keyid, key, counter, slot, cipher, opened) == LogClass::None && opened == plain,
           "GCM line opens under its counter");
    Line flipped = cipher;
    flipped[rng() % 64] ^= static_cast<uint8_t>(1u << (rng() % 8));
    expect(gcm_open(region, line_addr, keyid, key, counter, slot, flipped, opened) == LogClass::DataTag,
           "GCM bit flip fails DATA_TAG");
    MacSlot foreign = slot;
    foreign.keyid = (keyid + 1) % 128;
    expect(gcm_open(region, line_addr, keyid, key, counter, foreign, cipher, opened) == LogClass::DataTag,
           "GCM foreign key ID fails");
    MacSlot reserved = slot;
    reserved.reserved = true;
    expect(gcm_open(region, line_addr, keyid, key, counter, reserved, cipher, opened) == LogClass::DataTag,
           "GCM reserved bit fails");
    GcmState::Counter older = counter;
    older.minor ^= 1;
    if (older.zero()) older.major = 1;
    expect(gcm_open(region, line_addr, keyid, key, older, slot, cipher, opened) == LogClass::DataTag,
           "GCM replayed counter fails");
    expect(gcm_open(region, line_addr + 64 * 8, keyid, key, counter, slot, cipher, opened) == LogClass::DataTag,
           "GCM spliced address fails");
  }

  Line opened = random_line(rng);
  expect(gcm_open(region, region.prot_base, 3, Key{}, GcmState::Counter{}, MacSlot{}, random_line(rng), opened) ==
                 LogClass::None &&
             opened == Line{},
         "GCM zero counter reads zeros without a check");
}

void test_meta_tags(std::mt19937_64& rng) {
  for (int round = 0; round < 50; round++) {
    Key internal = random_key(rng);
    uint64_t addr = (rng() & kAddrMask) & ~uint64_t{63};
    uint64_t version = rng() & ((uint64_t{1} << 56) - 1);
    Line content = random_line(rng);
    uint64_t tag = meta_tag(internal, addr, version, content);

    auto iv_bytes = pack_msb_first({{addr >> 6, 34}, {version, 56}, {0, 6}});
    expect(std::memcmp(meta_iv(addr, version).data(), iv_bytes.data(), 12) == 0, "metadata IV layout");
    std::vector<uint8_t> aad(content.begin(), content.end());
    for (int k = 57; k < 64; k++) aad[k] = 0;
    std::vector<uint8_t> reference;
    evp_gcm(internal.data(), iv_bytes, aad, {}, reference);
    expect(tag == first7(reference), "metadata tag matches EVP with empty plaintext");

    Line stored = content;
    for (int k = 0; k < 7; k++) stored[57 + k] = static_cast<uint8_t>(tag >> (8 * k));
    expect(meta_tag_ok(internal, addr, version, stored), "metadata tag checks in place");
    expect(!meta_tag_ok(internal, addr, version + 1, stored), "metadata tag bound to the version");
    expect(!meta_tag_ok(internal, addr + 64, version, stored), "metadata tag bound to the address");
    stored[rng() % 57] ^= 1;
    expect(!meta_tag_ok(internal, addr, version, stored), "metadata tag covers the content");
  }
}

// Layouts and address map

void test_layouts(std::mt19937_64& rng) {
  Line mac{};
  MacSlot slot{0x00'1122'3344'5566'77ull, 0x5A, false};
  set_mac_slot(mac, 3, slot);
  bool bytes_ok = true;
  for (int k = 0; k < 7; k++) bytes_ok &= mac[24 + k] == static_cast<uint8_t>(slot.tag >> (8 * k));
  expect(bytes_ok && mac[31] == 0x5A, "MAC slot 3 sits in bytes 24 to 31");
  slot.reserved = true;
  set_mac_slot(mac, 3, slot);
  expect(mac[31] == 0xDA, "MAC slot reserved bit is bit 63");
  MacSlot back = get_mac_slot(mac, 3);
  expect(back.tag == slot.tag && back.keyid == 0x5A && back.reserved, "MAC slot round trip");
  expect(get_mac_slot(mac, 2).tag == 0 && get_mac_slot(mac, 4).tag == 0, "MAC neighbours untouched");

  CounterLine counter;
  for (unsigned i = 0; i < 64; i++) counter.minor[i] = static_cast<uint8_t>(rng() % 64);
  counter.major = rng() & ((uint64_t{1} << 58) - 1);
  counter.tag = rng() & ((uint64_t{1} << 56) - 1);
  Line packed = pack(counter);
  expect(get_bits(packed, 6 * 10, 6) == counter.minor[10], "counter minor 10 at bits 65 to 60");
  expect((packed[0] & 0x3F) == counter.minor[0], "counter minor 0 in the low bits of byte 0");
  expect(get_bits(packed, 384, 58) == counter.major && packed[48] == static_cast<uint8_t>(counter.major),
         "counter major from bit 384");
  expect(get_bits(packed, 442, 14) == 0, "counter reserved bits zero");
  bool tag_ok = true;
  for (int k = 0; k < 7; k++) tag_ok &= packed[57 + k] == static_cast<uint8_t>(counter.tag >> (8 * k));
  expect(tag_ok, "counter tag in bytes 57 to 63");
  CounterLine unpacked = unpack_counter(packed);
  expect(unpacked.major == counter.major && unpacked.minor == counter.minor && unpacked.tag == counter.tag,
         "counter line round trip");

  TreeNode node;
  for (unsigned j = 0; j < 8; j++) node.version[j] = rng() & ((uint64_t{1} << 56) - 1);
  node.tag = rng() & ((uint64_t{1} << 56) - 1);
  Line node_line = pack(node);
  bool version_ok = true;
  for (int k = 0; k < 7; k++) version_ok &= node_line[7 * 5 + k] == static_cast<uint8_t>(node.version[5] >> (8 * k));
  expect(version_ok, "tree version 5 in bytes 35 to 41");
  expect(node_line[56] == 0 && get_bits(node_line, 456, 56) == node.tag, "tree reserved byte 56 and tag");
  TreeNode node_back = unpack_node(node_line);
  expect(node_back.version == node.version && node_back.tag == node.tag, "tree node round trip");
}

void test_region_map() {
  RegionMap one{0x00'4000'0000, kGiB, 0x00'1000'0000};
  expect(one.pages() == (1u << 18), "1 GiB holds 2^18 pages");
  expect(one.node_levels() == 4, "1 GiB has four node levels");
  expect(one.level_nodes(4) == 64, "1 GiB top level has 64 nodes");
  RegionMap sixteen{0x04'0000'0000, 16 * kGiB, 0x08'0000'0000};
  expect(sixteen.node_levels() == 6, "16 GiB has six node levels");
  expect(sixteen.level_nodes(6) == 16, "16 GiB top level has 16 nodes");
  RegionMap two{0x00'8000'0000, 2 * kGiB, 0x00'2000'0000};
  expect(two.node_levels() == 5, "2 GiB has five node levels");

  uint64_t addr = one.prot_base + 123456 * 64;
  expect(one.line_index(addr) == 123456, "line index");
  expect(one.mac_line_addr(addr) == one.meta_base + (123456 / 8) * 64 && one.mac_slot(addr) == 123456 % 8,
         "MAC line and slot");
  expect(one.counter_line_addr(addr) == one.meta_base + kGiB / 8 + (123456 / 64) * 64, "counter line address");
  expect(one.level_base(1) == one.meta_base + kGiB / 8 + kGiB / 64, "tree level 1 follows the counter lines");
  expect(one.node_addr(2, 5) == one.level_base(1) + (one.pages() / 8) * 64 + 5 * 64, "tree level 2 node 5");
  double overhead = double(one.meta_end() - one.meta_base) / double(one.prot_size);
  expect(overhead > 0.142 && overhead < 0.144, "metadata overhead about 14.3 %");
  expect(sixteen.meta_end() - sixteen.meta_base < sixteen.prot_size / 4, "metadata fits the carve-out");
  expect(one.in_meta(one.meta_base + kGiB / 4 - 1) && !one.in_meta(one.meta_base + kGiB / 4), "carve-out is R/4");
}

// Bursts

void test_bursts() {
  AxReq incr;
  incr.addr = 0x1000 + 0x28;
  incr.len = 3;
  auto lines = burst_lines(incr);
  expect(lines.size() == 4 && lines[0] == 0x1000 && lines[3] == 0x10C0, "unaligned INCR covers aligned lines");
  incr.addr = 0x1FC0;
  incr.len = 0;
  expect(shape_ok(incr), "INCR single beat at the end of a page");
  incr.len = 1;
  expect(!shape_ok(incr), "INCR over 4 KiB refused");
  incr.addr = 0x1000;
  incr.len = 63;
  expect(shape_ok(incr), "INCR 64 beats in one page");
  incr.addr = 0x1001;
  expect(shape_ok(incr), "unaligned INCR of 64 beats ends on the page's last line");
  incr.addr = 0x1041;
  expect(!shape_ok(incr), "unaligned INCR of 64 beats from line 1 crosses 4 KiB");

  AxReq wrap;
  wrap.burst = static_cast<uint8_t>(BurstType::Wrap);
  wrap.addr = 0x2000 + 5 * 64;
  wrap.len = 7;
  lines = burst_lines(wrap);
  expect(lines.size() == 8 && lines[0] == 0x2140 && lines[2] == 0x21C0 && lines[3] == 0x2000 && lines[7] == 0x2100,
         "WRAP 8 wraps inside its 512-byte window");
  wrap.len = 15;
  wrap.addr = 0x3000 + 0x3C0;
  lines = burst_lines(wrap);
  expect(lines[0] == 0x33C0 && lines[1] == 0x3000, "WRAP 16 wraps at 1 KiB");
  wrap.len = 2;
  expect(!shape_ok(wrap), "WRAP of 3 beats refused");
  wrap.len = 3;
  wrap.addr = 0x3008;
  expect(!shape_ok(wrap), "unaligned WRAP refused");
  wrap.addr = 0x3000;
  wrap.size = 5;
  expect(!shape_ok(wrap), "AxSIZE 5 refused");
  wrap.size = 6;
  wrap.lock = true;
  expect(!shape_ok(wrap), "AxLOCK refused");
  wrap.lock = false;
  wrap.burst = 0;
  expect(!shape_ok(wrap), "FIXED refused");
  wrap.burst = 3;
  expect(!shape_ok(wrap), "reserved burst refused");
}

// Key port

void test_keys() {
  Key a{}, b{};
  a[0] = 1;
  b[0] = 2;
  KeyTable table(16);
  expect(table.command(KeyCmd::Nop, 0, Mode::Off, a, false) == KeyStatus::BadCmd, "NOP is BAD_CMD");
  expect(table.command(static_cast<KeyCmd>(7), 0, Mode::Off, a, false) == KeyStatus::BadCmd, "code 7 is BAD_CMD");
  expect(table.command(KeyCmd::Commit, 3, Mode::Xts, a, false) == KeyStatus::NotStaged, "XTS with nothing staged");
  expect(table.command(KeyCmd::LoadData, 0, Mode::Off, a, false) == KeyStatus::Ok, "LOAD_DATA");
  expect(table.command(KeyCmd::Commit, 3, Mode::Xts, a, false) == KeyStatus::NotStaged, "XTS with data half only");
  expect(table.command(KeyCmd::LoadData, 0, Mode::Off, a, false) == KeyStatus::Ok, "LOAD_DATA again");
  expect(table.command(KeyCmd::LoadTweak, 0, Mode::Off, b, false) == KeyStatus::Ok, "LOAD_TWEAK");
  expect(table.command(KeyCmd::Commit, 3, Mode::Off, a, false) == KeyStatus::BadCmd, "COMMIT mode off");
  table.command(KeyCmd::LoadData, 0, Mode::Off, a, false);
  expect(table.command(KeyCmd::Commit, 16, Mode::Off, a, false) == KeyStatus::BadKeyId,
         "key ID checked before mode");
  expect(table.command(KeyCmd::Commit, 16, Mode::Gcm, a, false) == KeyStatus::BadKeyId,
         "key ID checked before staging");
  table.command(KeyCmd::LoadTweak, 0, Mode::Off, a, false);
  expect(table.command(KeyCmd::Commit, 3, Mode::Off, a, false) == KeyStatus::BadCmd, "mode checked before staging");
  expect(table.command(KeyCmd::Commit, 3, Mode::Xts, a, false) == KeyStatus::NotStaged,
         "staging cleared by the refused COMMIT");
  table.command(KeyCmd::LoadData, 0, Mode::Off, a, false);
  table.command(KeyCmd::LoadTweak, 0, Mode::Off, b, false);
  expect(table.command(KeyCmd::Commit, 16, Mode::Xts, a, false) == KeyStatus::BadKeyId, "COMMIT key ID 16 of 16");
  table.command(KeyCmd::LoadData, 0, Mode::Off, a, false);
  table.command(KeyCmd::LoadTweak, 0, Mode::Off, b, false);
  expect(table.command(KeyCmd::Commit, 3, Mode::Xts, Key{}, false) == KeyStatus::Ok, "COMMIT XTS");
  expect(table.entry(3).mode == Mode::Xts && table.entry(3).data == a && table.entry(3).tweak == b,
         "XTS entry holds both halves");
  expect(table.command(KeyCmd::Commit, 4, Mode::Bypass, a, false) == KeyStatus::Ok, "bypass needs no staging");
  table.command(KeyCmd::LoadData, 0, Mode::Off, a, false);
  expect(table.command(KeyCmd::Commit, 5, Mode::Gcm, a, false) == KeyStatus::NotBuilt, "GCM before the build");
  table.command(KeyCmd::LoadData, 0, Mode::Off, a, false);
  expect(table.command(KeyCmd::Commit, 5, Mode::Gcm, a, true) == KeyStatus::Ok, "GCM after the build");
  expect(table.command(KeyCmd::CommitInternal, 0, Mode::Off, a, false) == KeyStatus::NotStaged,
         "internal key needs the data half");
  table.command(KeyCmd::LoadData, 0, Mode::Off, b, false);
  expect(table.command(KeyCmd::CommitInternal, 0, Mode::Off, a, false) == KeyStatus::InUse,
         "internal key refused while key ID 5 is in GCM mode");
  expect(table.command(KeyCmd::CommitInternal, 0, Mode::Off, a, false) == KeyStatus::NotStaged,
         "refused COMMIT_INTERNAL cleared the staging");
  table.command(KeyCmd::Zeroize, 5, Mode::Off, a, false);
  table.command(KeyCmd::LoadData, 0, Mode::Off, b, false);
  expect(table.command(KeyCmd::CommitInternal, 0, Mode::Off, a, false) == KeyStatus::Ok &&
             table.internal_key() == b,
         "COMMIT_INTERNAL");
  expect(table.command(KeyCmd::Zeroize, 16, Mode::Off, a, false) == KeyStatus::BadKeyId, "ZEROIZE key ID 16 of 16");
  expect(table.command(KeyCmd::Zeroize, 3, Mode::Off, a, false) == KeyStatus::Ok && table.entry(3).mode == Mode::Off &&
             table.entry(3).data == Key{},
         "ZEROIZE");
}

// Registers

void test_registers() {
  Registers regs;
  expect(regs.read(reg::kId).rdata == reg::kIdValue, "ID");
  expect(regs.read(0x00C).slverr && regs.write(0x100, 1, 0xF).slverr, "unmapped offsets");
  expect(regs.read(reg::kStatus).rdata == reg::kStatusRun, "status after reset");

  regs.write(reg::kProtBaseLo, 0xFFFFFFFF, 0xF);
  expect(regs.read(reg::kProtBaseLo).rdata == 0xC0000000, "base low keeps bits 31:30");
  regs.write(reg::kProtBaseLo, 0, 0x7);
  expect(regs.read(reg::kProtBaseLo).rdata == 0xC0000000, "PSTRB byte 3 off keeps the field");
  regs.write(reg::kProtBaseLo, 0, 0xF);

  // 2 GiB region at 4 GiB, carve-out at 512 MiB
  regs.write(reg::kProtBaseHi, 1, 0xF);
  regs.write(reg::kProtSize, 1, 0xF);
  regs.write(reg::kMetaBaseLo, 0x20000000, 0xF);
  expect(!regs.write(reg::kRegionCtrl, 1, 0xF).slverr && regs.enabled(), "ENABLE accepted");
  expect(regs.write(reg::kProtSize, 2, 0xF).slverr, "region registers refused while enabled");
  expect(!regs.write(reg::kRegionCtrl, 0, 0xF).slverr && !regs.enabled(), "ENABLE cleared");
  regs.write(reg::kProtBaseLo, 0x40000000, 0xF);
  expect(regs.write(reg::kRegionCtrl, 1, 0xF).slverr && !regs.enabled(), "misaligned base refused");
  regs.write(reg::kProtBaseLo, 0, 0xF);
  regs.write(reg::kMetaBaseHi, 1, 0xF);
  regs.write(reg::kMetaBaseLo, 0x40000000, 0xF);
  expect(regs.write(reg::kRegionCtrl, 1, 0xF).slverr, "overlapping carve-out refused");
  regs.write(reg::kMetaBaseHi, 0, 0xF);
  regs.write(reg::kMetaBaseLo, 0x10000000, 0xF);
  expect(regs.write(reg::kRegionCtrl, 1, 0xF).slverr, "carve-out aligned to 256 MiB but not R/4 refused");
  regs.write(reg::kMetaBaseLo, 0x20000000, 0xF);
  regs.write(reg::kProtSize, 5, 0xF);
  expect(regs.write(reg::kRegionCtrl, 1, 0xF).slverr, "size 5 refused");
  regs.write(reg::kProtSize, 1, 0xF);

  regs.write(reg::kCtrl, reg::kCtrlCfgLock | reg::kCtrlLockdownEn, 0xF);
  expect(regs.lockdown_enabled(), "the write that sets CFG_LOCK also writes LOCKDOWN_EN");
  expect(regs.write(reg::kProtSize, 0, 0xF).slverr && regs.write(reg::kRegionCtrl, 1, 0xF).slverr,
         "CFG_LOCK refuses region writes");
  regs.write(reg::kCtrl, 0, 0xF);
  expect(regs.cfg_locked() && regs.lockdown_enabled(), "CFG_LOCK only cleared by reset, LOCKDOWN_EN frozen");

  regs.write(reg::kIrqEnable, 3, 0xF);
  for (unsigned k = 0; k < 18; k++) regs.push_log({LogClass::DataPoison, 0x1000 + 64 * k, k});
  expect((regs.read(reg::kLogStatus).rdata & 0x1F) == 16 && (regs.read(reg::kLogStatus).rdata >> 16) == 2,
         "log holds 16 and counts 2 lost");
  expect(regs.read(reg::kIrqStatus).rdata == 3 && regs.irq(), "LOG and LOG_OVERFLOW raised");
  expect(regs.read(reg::kLogAddrLo).rdata == 0x1000 && regs.read(reg::kLogInfo).rdata == (5u | reg::kInfoValid),
         "head entry");
  regs.write(reg::kLogPop, 1, 0xF);
  expect(regs.read(reg::kLogAddrLo).rdata == 0x1040 && (regs.read(reg::kLogInfo).rdata >> 8 & 0x7F) == 1,
         "pop moves the head");
  regs.write(reg::kIrqStatus, 1, 0xF);
  expect(regs.read(reg::kIrqStatus).rdata == 2 && regs.irq(), "RW1C clears one bit");
  regs.write(reg::kIrqEnable, 1, 0xF);
  expect(!regs.irq(), "irq masked by enable");
}

// Transaction model

Key key_bytes(uint8_t seed) {
  Key key;
  for (unsigned k = 0; k < 32; k++) key[k] = static_cast<uint8_t>(seed + 7 * k);
  return key;
}

void commit(Model& model, unsigned keyid, Mode mode, uint8_t seed) {
  model.key_command(KeyCmd::LoadData, 0, Mode::Off, key_bytes(seed));
  model.key_command(KeyCmd::LoadTweak, 0, Mode::Off, key_bytes(seed + 100));
  expect(model.key_command(KeyCmd::Commit, keyid, mode, Key{}) == KeyStatus::Ok, "model COMMIT");
}

void test_model(std::mt19937_64& rng) {
  Model model;
  commit(model, 1, Mode::Bypass, 1);
  commit(model, 2, Mode::Xts, 2);

  // refusal precedence
  AxReq req;
  req.keyid = 9;
  req.burst = 0;
  expect(model.check(req) == Refusal::KeyId, "key ID before shape");
  req.keyid = 2;
  expect(model.check(req) == Refusal::Shape, "shape");
  req.burst = 1;
  expect(model.check(req) == Refusal::None, "legal XTS burst");

  // XTS write then read back, with the expected DRAM image
  AxReq write;
  write.id = 7;
  write.addr = 0x4000;
  write.len = 1;
  write.keyid = 2;
  model.accept_write(write);
  Line first = random_line(rng), second = random_line(rng);
  model.write_beat(first, kAllStrobes, false, false);
  model.write_beat(second, kAllStrobes, true, false);
  expect(model.check_b(7, Resp::Okay).empty(), "XTS write B OKAY");
  expect(model.dram_line(0x4040).data == evp_xts(key_bytes(2), key_bytes(102), 0x4040, second, 1),
         "XTS DRAM image matches EVP");

  AxReq read = write;
  read.id = 3;
  model.accept_read(read);
  expect(model.check_read_beat(3, first, Resp::Okay, false, false).empty(), "XTS read beat 0");
  expect(!model.check_read_beat(3, first, Resp::Okay, false, true).empty(), "wrong data is caught");

  // partial write: read-modify-write
  write.len = 0;
  model.accept_write(write);
  Line patch = random_line(rng);
  Strobe strobes = 0x00000000FFFF0000ull;
  model.write_beat(patch, strobes, true, false);
  expect(model.check_b(7, Resp::Okay).empty(), "RMW B OKAY");
  expect(model.dram_line(0x4000).data == evp_xts(key_bytes(2), key_bytes(102), 0x4000, merge(first, patch, strobes), 1),
         "RMW merges under the strobes");

  // RMW whose read is poisoned: dropped, SLVERR, logged
  model.set_read_fault(0x4000, ReadFault::Poison);
  Line before = model.dram_line(0x4000).data;
  model.accept_write(write);
  model.write_beat(patch, 1, true, false);
  expect(model.check_b(7, Resp::SlvErr).empty(), "failed RMW B SLVERR");
  expect(model.dram_line(0x4000).data == before, "failed RMW writes nothing");
  auto log = model.log_expected();
  expect(log.size() == 1 && log[0].log_class == LogClass::DataPoison && log[0].addr == 0x4000 && log[0].keyid == 2,
         "failed RMW logged DATA_POISON");
  model.set_read_fault(0x4000, ReadFault::None);

  // a read overtaken by a later write may return either value
  read.len = 0;
  model.accept_read(read);
  Line newer = random_line(rng);
  model.accept_write(write);
  model.write_beat(newer, kAllStrobes, true, false);
  expect(model.check_read_beat(3, newer, Resp::Okay, false, true).empty(), "read may see a later write");
  expect(model.check_b(7, Resp::Okay).empty(), "B of the later write");

  // WLAST early: beat 1 of 4 and every later beat discarded
  write.addr = 0x5000;
  write.len = 3;
  model.accept_write(write);
  for (int beat = 0; beat < 4; beat++) model.write_beat(line_of(beat), kAllStrobes, beat == 1, false);
  expect(model.check_b(7, Resp::SlvErr).empty(), "WLAST mismatch SLVERR");
  expect(model.dram_line(0x5000).data == xts_encrypt(key_bytes(2), key_bytes(102), 0x5000, line_of(0)),
         "beat before the bad WLAST written");
  expect(model.dram_line(0x5040).data == Line{}, "beat with the bad WLAST discarded");
  log = model.log_expected();
  bool protocol = false;
  for (auto& entry : log) protocol |= entry.log_class == LogClass::Protocol && entry.addr == 0x5040;
  expect(protocol, "PROTOCOL logged with the first bad beat's line");

  // refused read: SLVERR, zero data, no poison
  read.keyid = 5;
  read.len = 1;
  model.accept_read(read);
  expect(model.check_read_beat(3, Line{}, Resp::SlvErr, false, false).empty(), "refused beat 0");
  expect(!model.check_read_beat(3, Line{}, Resp::Okay, false, true).empty(), "refused beat with OKAY is caught");

  // bypass partial write merges in DRAM
  AxReq bypass;
  bypass.id = 1;
  bypass.addr = 0x8000;
  bypass.keyid = 1;
  model.accept_write(bypass);
  model.write_beat(line_of(9), 0xFF, true, true);
  expect(model.check_b(1, Resp::Okay).empty(), "bypass B");
  Line expected{};
  for (int k = 0; k < 8; k++) expected[k] = line_of(9)[k];
  expect(model.dram_line(0x8000).data == expected && model.dram_line(0x8000).poison, "bypass strobes and poison");
}

void test_model_gcm(std::mt19937_64& rng) {
  Model model;
  model.apb_write(reg::kProtBaseHi, 1, 0xF);
  model.apb_write(reg::kMetaBaseLo, 0x40000000, 0xF);
  expect(!model.apb_write(reg::kRegionCtrl, 1, 0xF).slverr, "GCM region enabled");
  expect(!model.build_region(), "build refused without the internal key");
  model.key_command(KeyCmd::LoadData, 0, Mode::Off, key_bytes(40));
  model.key_command(KeyCmd::CommitInternal, 0, Mode::Off, Key{});
  expect(model.build_region(), "build");
  model.key_command(KeyCmd::LoadData, 0, Mode::Off, key_bytes(41));
  model.key_command(KeyCmd::CommitInternal, 0, Mode::Off, Key{});
  expect(!model.regs().built(), "a new internal key clears BUILT");
  expect(model.build_region() && model.regs().built(), "second build");
  commit(model, 8, Mode::Gcm, 8);
  commit(model, 9, Mode::Gcm, 9);
  const RegionMap region = model.regs().region();

  AxReq outside;
  outside.keyid = 8;
  outside.addr = 0x1000;
  expect(model.check(outside) == Refusal::Area, "GCM key ID outside the region");
  outside.addr = region.meta_base;
  outside.keyid = 8;
  expect(model.check(outside) == Refusal::Area, "carve-out refused");

  // a neighbour on the page written once by key ID 9
  uint64_t page = region.prot_base + 0x40000;
  uint64_t neighbour = page + 64 * 5;
  AxReq write;
  write.id = 2;
  write.addr = neighbour;
  write.keyid = 9;
  Line neighbour_data = random_line(rng);
  model.accept_write(write);
  model.write_beat(neighbour_data, kAllStrobes, true, false);
  model.check_b(2, Resp::Okay);

  // hammer one line 130 times under key ID 8: overflows at writes 64 and 128
  write.addr = page;
  write.keyid = 8;
  Line last{};
  for (int k = 0; k < 130; k++) {
    last = random_line(rng);
    model.accept_write(write);
    model.write_beat(last, kAllStrobes, true, false);
    model.check_b(2, Resp::Okay);
    if (k == 62) expect(model.gcm().counter(page).minor == 63 && model.gcm().overflows() == 0, "63 writes, minor 63");
    if (k == 63) expect(model.gcm().counter(page).major == 1 && model.gcm().counter(page).minor == 0, "overflow at 64");
  }
  expect(model.gcm().overflows() == 2, "two overflows in 130 writes");
  GcmState::Counter counter = model.gcm().counter(page);
  expect(counter.major == 2 && counter.minor == 2, "counter after 130 writes");

  AxReq read;
  read.id = 4;
  read.addr = page;
  read.keyid = 8;
  model.accept_read(read);
  expect(model.check_read_beat(4, last, Resp::Okay, false, true).empty(), "hammered line reads back");
  read.addr = neighbour;
  read.keyid = 9;
  model.accept_read(read);
  expect(model.check_read_beat(4, neighbour_data, Resp::Okay, false, true).empty(),
         "neighbour re-encrypted under its own key ID");
  read.addr = page + 64 * 7;
  read.keyid = 8;
  model.accept_read(read);
  expect(model.check_read_beat(4, Line{}, Resp::Okay, false, true).empty(), "unwritten line now encrypted zeros");
  read.keyid = 9;
  model.accept_read(read);
  expect(model.check_read_beat(4, Line{}, Resp::SlvErr, true, true).empty(), "other key ID fails its tag");

  // the DRAM holds EVP's ciphertext of the zeros under major 2, minor 0
  model.dram_quiet();
  uint64_t zero_line = page + 64 * 7;
  auto iv = pack_msb_first({{region.line_index(zero_line), 28}, {2, 58}, {0, 6}, {0, 4}});
  auto aad = pack_msb_first({{zero_line, 64}, {8, 8}, {0, 56}});
  std::vector<uint8_t> tag;
  auto reference = evp_gcm(key_bytes(8).data(), iv, aad, std::vector<uint8_t>(64, 0), tag);
  expect(std::memcmp(model.dram_line(zero_line).data.data(), reference.data(), 64) == 0, "re-encrypted zeros match EVP");
  expect(model.gcm().slot(zero_line).tag == first7(tag), "re-encrypted zeros tag");

  // a zeroized owner: REKEY_KEY at the next overflow
  model.key_command(KeyCmd::Zeroize, 9, Mode::Off, Key{});
  write.addr = page;
  for (int k = 0; k < 62; k++) {
    model.accept_write(write);
    model.write_beat(random_line(rng), kAllStrobes, true, false);
    model.check_b(2, Resp::Okay);
  }
  model.dram_quiet();
  bool rekey_key = false;
  for (auto& entry : model.log_expected())
    rekey_key |= entry.log_class == LogClass::RekeyKey && entry.addr == neighbour && entry.keyid == 9;
  expect(rekey_key && model.gcm().overflows() == 3, "REKEY_KEY for a line of a zeroized key ID");

  // a rebuild zeroes every counter, so a line written before it reads as zeros under a new key
  commit(model, 8, Mode::Bypass, 8);
  model.key_command(KeyCmd::Zeroize, 9, Mode::Off, Key{});
  model.key_command(KeyCmd::LoadData, 0, Mode::Off, key_bytes(42));
  model.key_command(KeyCmd::CommitInternal, 0, Mode::Off, Key{});
  expect(model.build_region(), "rebuild after the key IDs left GCM mode");
  commit(model, 8, Mode::Gcm, 18);
  read.addr = page;
  read.keyid = 8;
  model.accept_read(read);
  expect(model.check_read_beat(4, Line{}, Resp::Okay, false, true).empty(), "line written before the rebuild reads as zeros");
  model.accept_read(read);
  expect(!model.check_read_beat(4, last, Resp::Okay, false, true).empty(), "old data after the rebuild is caught");

  // (key, IV) monitor
  IvMonitor monitor;
  expect(monitor.use(key_bytes(1), gcm_data_iv(1, 2, 3)), "first use of an IV");
  expect(monitor.use(key_bytes(1), gcm_data_iv(1, 2, 4)), "another IV");
  expect(!monitor.use(key_bytes(1), gcm_data_iv(1, 2, 3)), "repeated IV caught");
}

// Re-encryption with writes of the page in flight, a key update racing it, and the statistics

Model built_model(const std::vector<unsigned>& gcm_keyids) {
  Model model;
  model.apb_write(reg::kProtBaseHi, 1, 0xF);
  model.apb_write(reg::kMetaBaseLo, 0x40000000, 0xF);
  model.apb_write(reg::kRegionCtrl, 1, 0xF);
  model.key_command(KeyCmd::LoadData, 0, Mode::Off, key_bytes(50));
  model.key_command(KeyCmd::CommitInternal, 0, Mode::Off, Key{});
  model.build_region();
  for (unsigned keyid : gcm_keyids) commit(model, keyid, Mode::Gcm, static_cast<uint8_t>(keyid));
  return model;
}

void write_line(Model& model, uint64_t addr, unsigned keyid, const Line& data, uint16_t id = 1) {
  AxReq write;
  write.id = id;
  write.addr = addr;
  write.keyid = static_cast<uint8_t>(keyid);
  model.accept_write(write);
  model.write_beat(data, kAllStrobes, true, false);
}

// EVP's ciphertext of one data line
Line evp_line(const RegionMap& region, uint64_t addr, unsigned keyid, const Key& key, uint64_t major, unsigned minor,
              const Line& plain) {
  auto iv = pack_msb_first({{region.line_index(addr), 28}, {major, 58}, {minor, 6}, {0, 4}});
  auto aad = pack_msb_first({{addr, 64}, {keyid, 8}, {0, 56}});
  std::vector<uint8_t> tag;
  auto cipher = evp_gcm(key.data(), iv, aad, std::vector<uint8_t>(plain.begin(), plain.end()), tag);
  Line line{};
  std::memcpy(line.data(), cipher.data(), 64);
  return line;
}

// Takes every write owed on a line and returns the (major, minor) of each IV in order
std::vector<std::pair<uint64_t, unsigned>> owed_counters(Model& model, uint64_t addr, std::vector<Line>* ciphers) {
  std::vector<std::pair<uint64_t, unsigned>> counters;
  Model::DataWrite write;
  while (model.take_data_write(addr, write)) {
    uint64_t bits = 0;
    for (unsigned k = 3; k < 12; k++) bits = bits << 8 | write.iv[k];
    // IV bytes 3 to 11 hold index bits 3:0, major, minor and four zero bits
    unsigned minor = static_cast<unsigned>((bits >> 4) & 63);
    uint64_t major = (bits >> 10) & ((uint64_t{1} << 58) - 1);
    counters.push_back({major, minor});
    if (ciphers) ciphers->push_back(write.cipher);
  }
  return counters;
}

// A MAC line that a re-encryption fetches comes back with poison, an error response or both.
// It is logged once, as META_POISON unless only the error came, and its lines are rewritten
// as zeros under key ID 0.
void check_rekey_mac_fault(std::mt19937_64& rng, bool poison, bool error) {
  Model model = built_model({8});
  const RegionMap region = model.regs().region();
  uint64_t line = region.prot_base + 0xC000;
  uint64_t mac_line = region.mac_line_addr(line + 64 * 8);
  Model::DataWrite owed;
  for (int i = 8; i < 16; i++) {
    write_line(model, line + 64 * i, 8, random_line(rng));
    while (model.take_data_write(line + 64 * i, owed)) {
    }
  }
  model.expect_rekey_mac_fault(mac_line, poison, error);
  for (int k = 0; k < 64; k++) write_line(model, line, 8, random_line(rng));
  model.dram_quiet();
  LogClass want = poison ? LogClass::MetaPoison : LogClass::DramRdErr;
  std::vector<Registers::LogEntry> log = model.log_expected();
  expect(log.size() == 1 && log[0].log_class == want && log[0].addr == mac_line && log[0].keyid == 0,
         "a failed MAC fetch at re-encryption is one entry with key ID 0");
  Model::DramLine failed = model.dram_line(line + 64 * 9);
  expect(failed.data == Line{} && failed.slot.tag == 0 && failed.slot.keyid == 0,
         "lines under the failed MAC line are rewritten as zeros under key ID 0");
  expect(model.dram_line(line + 64 * 16).slot.keyid == 8, "lines of other MAC lines keep the writer's key ID");
}

void test_model_rekey(std::mt19937_64& rng) {
  using Counters = std::vector<std::pair<uint64_t, unsigned>>;
  const Key key8 = key_bytes(8);

  // line 5 at minor 7 and line 6 at minor 63; a write to line 5 is still owed when line 6
  // overflows, and another follows
  for (int ahead = 0; ahead < 2; ahead++) {
    Model model = built_model({8});
    const RegionMap region = model.regs().region();
    uint64_t line5 = region.prot_base + 0x7000 + 5 * 64, line6 = line5 + 64;
    for (int k = 0; k < 7; k++) write_line(model, line5, 8, random_line(rng));
    for (int k = 0; k < 63; k++) write_line(model, line6, 8, random_line(rng));
    Line before = Line{};
    {
      Model::DramLine stored = model.dram_line(line5);
      gcm_decrypt(key8, gcm_data_iv(region.line_index(line5), 0, 7), gcm_data_aad(line5, 8).data(), 16, &stored.data,
                  stored.slot.tag, &before);
    }
    owed_counters(model, line5, nullptr);
    owed_counters(model, line6, nullptr);
    Line plain5 = random_line(rng), plain6 = random_line(rng), later5 = random_line(rng);
    write_line(model, line5, 8, plain5);
    write_line(model, line6, 8, plain6, 2);
    write_line(model, line5, 8, later5, 3);
    expect(model.rekeys() == 1 && model.lines_unsettled() == 63, "overflow leaves 63 lines to settle");

    AxReq read;
    read.id = 9;
    read.addr = line5;
    read.keyid = 8;
    model.accept_read(read);
    expect(model.check_read_beat(9, later5, Resp::Okay, false, true).empty(), "held writes read back in W order");

    // line 5: either its write took minor 8 before the hand-over, or it was held
    Line first = ahead ? evp_line(region, line5, 8, key8, 0, 8, plain5) : evp_line(region, line5, 8, key8, 1, 0, before);
    expect(model.settle_data_write(line5, first), ahead ? "write ahead of the hold settles" : "hold settles");
    std::vector<Line> ciphers;
    Counters seen = owed_counters(model, line5, &ciphers);
    Counters want = ahead ? Counters{{0, 8}, {1, 0}, {1, 1}} : Counters{{1, 0}, {1, 1}, {1, 2}};
    expect(seen == want, ahead ? "line 5 writes: minor 8, re-encryption, minor 1"
                               : "line 5 writes: re-encryption, then minors 1 and 2");
    expect(!ciphers.empty() && ciphers.back() == evp_line(region, line5, 8, key8, 1, ahead ? 1 : 2, later5),
           "line 5's last write matches EVP");
    expect(model.gcm().counter(line5).major == 1 && model.gcm().counter(line5).minor == (ahead ? 1u : 2u),
           "line 5 counter after settling");
    expect(owed_counters(model, line6, nullptr) == Counters{{1, 0}}, "overflowing line at minor 0");

    // a never-written line read during the hold by another key ID: zeros from before the
    // re-encryption, or its tag failing after it
    uint64_t line9 = line5 + 4 * 64;
    commit(model, 9, Mode::Gcm, 9);
    read.addr = line9;
    read.keyid = 9;
    model.accept_read(read);
    expect(model.check_read_beat(9, Line{}, Resp::Okay, false, true).empty(), "old zeros during the hold");
    model.accept_read(read);
    expect(model.check_read_beat(9, Line{}, Resp::SlvErr, true, true).empty(), "foreign tag during the hold");

    // a never-written line, settled by its DRAM write
    expect(model.settle_data_write(line9, evp_line(region, line9, 8, key8, 1, 0, Line{})), "zeros under major 1");
    expect(owed_counters(model, line9, nullptr) == Counters{{1, 0}}, "never-written line owed once");
    expect(!model.settle_data_write(line9, Line{}), "a settled line takes no more settling");
    model.check_b(1, Resp::Okay);
    model.check_b(2, Resp::Okay);
    model.accept_read(read);
    expect(!model.check_read_beat(9, Line{}, Resp::Okay, false, true).empty(), "no old zeros after the release");
    model.dram_quiet();
    expect(model.lines_unsettled() == 0 && model.data_writes_owed() == 61, "the other lines settle at the end");
  }

  // the writer's key ID updated between its AW and the overflowing W beat: its other lines are
  // re-encrypted under the key the burst was accepted with
  {
    Model model = built_model({8});
    const RegionMap region = model.regs().region();
    uint64_t line0 = region.prot_base + 0x9000, line1 = line0 + 64;
    write_line(model, line1, 8, random_line(rng));
    for (int k = 0; k < 63; k++) write_line(model, line0, 8, random_line(rng));
    AxReq write;
    write.id = 1;
    write.addr = line0;
    write.keyid = 8;
    model.accept_write(write);
    model.key_command(KeyCmd::LoadData, 0, Mode::Off, key_bytes(99));
    model.key_command(KeyCmd::Commit, 8, Mode::Gcm, Key{});
    model.write_beat(random_line(rng), kAllStrobes, true, false);
    model.dram_quiet();
    expect(model.log_expected().empty(), "no REKEY_TAG for a line of the writer under its old key");
    expect(model.gcm().slot(line1).keyid == 8 && model.dram_line(line1).major == 1, "line 1 re-encrypted");
  }

  // A write of line 0 whose W beat follows the overflowing one of line 23 can still take its
  // counter before the hold catches it. Its first DRAM write tells which, and without that
  // write the model falls back to W order, which holds it.
  for (int settled = 0; settled < 2; settled++) {
    Model model = built_model({8});
    const RegionMap region = model.regs().region();
    uint64_t line0 = region.prot_base + 0xB000, line23 = line0 + 23 * 64;
    write_line(model, line0, 8, random_line(rng));
    for (int k = 0; k < 63; k++) write_line(model, line23, 8, random_line(rng));
    owed_counters(model, line0, nullptr);
    owed_counters(model, line23, nullptr);
    Line plain0 = random_line(rng);
    write_line(model, line23, 8, random_line(rng), 2);
    write_line(model, line0, 8, plain0, 3);
    if (settled)
      expect(model.settle_data_write(line0, evp_line(region, line0, 8, key8, 0, 2, plain0)),
             "a later write that took minor 2 under the old major settles ahead");
    std::vector<Line> ciphers;
    Counters seen = owed_counters(model, line0, &ciphers);
    Counters want = settled ? Counters{{0, 2}, {1, 0}} : Counters{{1, 0}, {1, 1}};
    expect(seen == want, settled ? "line 0 writes: minor 2, then its re-encryption at minor 0"
                                 : "line 0 writes: re-encryption, then minor 1");
    Line last = evp_line(region, line0, 8, key8, 1, settled ? 0 : 1, plain0);
    expect(!ciphers.empty() && ciphers.back() == last, "line 0 ends with the write's data under major 1");
  }

  // statistics: lines per mode, pages re-encrypted, responses, failures per class, clear
  {
    Model model = built_model({8});
    commit(model, 1, Mode::Bypass, 1);
    const RegionMap region = model.regs().region();
    uint64_t line = region.prot_base + 0xA000;
    model.set_read_fault(line + 128, ReadFault::Error);
    write_line(model, line + 128, 8, random_line(rng));
    model.set_write_fault(line + 128, false);
    for (int k = 0; k < 64; k++) write_line(model, line, 8, random_line(rng));
    write_line(model, 0x2000, 1, random_line(rng));
    AxReq read;
    read.id = 3;
    read.addr = line + 64;
    read.keyid = 8;
    model.accept_read(read);
    model.check_read_beat(3, Line{}, Resp::Okay, false, true);
    expect(model.apb_read(reg::kStatRekeys).rdata == 1 && model.apb_read(reg::kStatWrGcm).rdata == 65 &&
               model.apb_read(reg::kStatWrBypass).rdata == 1 && model.apb_read(reg::kStatRdGcm).rdata == 1,
           "statistics count lines per mode and pages re-encrypted");
    model.check_b(1, Resp::SlvErr);
    expect(model.apb_read(reg::kStatSlvErr).rdata == 1, "SLVERR responses counted");
    expect(!model.apb_read(reg::kStatMetaHit).slverr && reg::stat_timing(reg::kStatMetaHit) &&
               !reg::stat_timing(reg::kStatRekeys),
           "timing-dependent counters are mapped but not predicted");
    expect(model.apb_read(0x0C0).slverr && !model.apb_read(reg::kStatPfUsed).slverr, "no counter at 0x0C0");
    model.dram_quiet();
    bool logged = false;
    for (auto& entry : model.log_expected())
      logged |= entry.log_class == LogClass::DramRdErr && entry.addr == line + 128 && entry.keyid == 8;
    expect(logged && model.apb_read(reg::stat_err(LogClass::DramRdErr)).rdata == 1 &&
               model.apb_read(reg::stat_err(LogClass::RekeyTag)).rdata == 0,
           "a read error during re-encryption is DRAM_RDERR, counted in SME_STAT_ERR_7");
    Model::DramLine failed = model.dram_line(line + 128);
    expect(failed.data == Line{} && failed.slot.tag == 0 && failed.slot.keyid == 8, "failed line: zeros, zero tag");
    expect(!model.apb_write(reg::kStatCtrl, 1, 0xF).slverr && model.apb_read(reg::kStatRekeys).rdata == 0 &&
               model.apb_read(reg::kStatCtrl).rdata == 0,
           "SME_STAT_CTRL clears every counter");
  }

  // a poisoned MAC line during re-encryption
  check_rekey_mac_fault(rng, true, false);
}

// One single-line read of a line, checked against the given beat
std::string read_line(Model& model, uint64_t addr, unsigned keyid, const Line& data, Resp resp, bool poison) {
  AxReq read;
  read.id = 9;
  read.addr = addr;
  read.keyid = static_cast<uint8_t>(keyid);
  model.accept_read(read);
  return model.check_read_beat(9, data, resp, poison, true);
}

bool logged(const Model& model, LogClass log_class, uint64_t addr, unsigned keyid) {
  for (auto& entry : model.log_expected())
    if (entry.log_class == log_class && entry.addr == addr && entry.keyid == keyid) return true;
  return false;
}

// Error responses to a re-encryption's line writes and to its metadata write-backs
void test_model_rekey_write_error(std::mt19937_64& rng) {
  const Key key8 = key_bytes(8);

  // lines of two key IDs and a never-written line get an error on their re-encryption write
  {
    Model model = built_model({8, 9});
    const RegionMap region = model.regs().region();
    uint64_t line0 = region.prot_base + 0xE000, line2 = line0 + 2 * 64, line3 = line0 + 3 * 64;
    uint64_t line40 = line0 + 40 * 64;
    Line plain2 = random_line(rng), plain3 = random_line(rng);
    write_line(model, line2, 8, plain2);
    write_line(model, line3, 9, plain3, 2);
    owed_counters(model, line2, nullptr);
    owed_counters(model, line3, nullptr);
    Line old2 = model.dram_line(line2).data;
    model.expect_rekey_write_error(line2);
    model.expect_rekey_write_error(line3);
    model.expect_rekey_write_error(line40);
    for (int k = 0; k < 64; k++) write_line(model, line0, 8, random_line(rng));
    expect(model.rekeys() == 1, "write errors: one re-encryption");

    // the engine still owes the re-encrypted ciphertext
    expect(model.settle_data_write(line2, evp_line(region, line2, 8, key8, 1, 0, plain2)),
           "write errors: the failing write carries the re-encryption");
    model.dram_quiet();
    std::vector<Registers::LogEntry> log = model.log_expected();
    expect(log.size() == 3 && logged(model, LogClass::DramWrErr, line2, 8) &&
               logged(model, LogClass::DramWrErr, line3, 9) && logged(model, LogClass::DramWrErr, line40, 8),
           "write errors: one DRAM_WRERR per failed line, under the line's key ID");
    Model::DramLine kept = model.dram_line(line2);
    expect(kept.data == old2 && kept.major == 1 && kept.minor == 0 && kept.slot.keyid == 8 &&
               kept.slot.tag == model.gcm().slot(line2).tag && kept.slot.tag != 0,
           "write errors: DRAM keeps the old line, the slot takes the new tag");
    const std::vector<MacSlot>& history = model.gcm().slot_history(line2);
    expect(history.size() >= 2 && history.back().tag == 0 && history.back().keyid == 8,
           "write errors: a zero tag is also allowed in the slot");

    expect(read_line(model, line2, 8, Line{}, Resp::SlvErr, true).empty() &&
               read_line(model, line3, 9, Line{}, Resp::SlvErr, true).empty() &&
               read_line(model, line40, 8, Line{}, Resp::SlvErr, true).empty(),
           "write errors: every failed line then fails its check");
    expect(!read_line(model, line2, 8, plain2, Resp::Okay, false).empty(), "write errors: no old data");
    expect(logged(model, LogClass::DataTag, line3, 9) &&
               model.apb_read(reg::stat_err(LogClass::DramWrErr)).rdata == 3 &&
               model.apb_read(reg::stat_err(LogClass::DataTag)).rdata == 3,
           "write errors: later reads are DATA_TAG, counted with the write errors");

    Line again = random_line(rng);
    write_line(model, line2, 8, again);
    expect(read_line(model, line2, 8, again, Resp::Okay, false).empty(), "write errors: a new write restores the line");
  }

  // write-backs of a MAC line and a counter line that get an error response
  {
    Model model = built_model({8});
    const RegionMap region = model.regs().region();
    uint64_t line0 = region.prot_base + 0x10000;
    std::vector<Line> plains;
    for (int i = 0; i < 10; i++) {
      plains.push_back(random_line(rng));
      write_line(model, line0 + i * 64, 8, plains.back());
    }
    uint64_t mac_line = region.mac_line_addr(line0 + 8 * 64);
    uint64_t counter_line = region.counter_line_addr(line0);
    model.meta_write_error(mac_line);
    expect(model.log_expected().size() == 1 && logged(model, LogClass::MetaWrErr, mac_line, 0),
           "write-back error: META_WRERR at the MAC line with key ID 0");
    expect(read_line(model, line0 + 9 * 64, 8, Line{}, Resp::SlvErr, true).empty() &&
               read_line(model, line0 + 9 * 64, 8, plains[9], Resp::Okay, false).empty(),
           "write-back error: a line under the MAC line may fail or read back");
    expect(!read_line(model, line0 + 64, 8, Line{}, Resp::SlvErr, true).empty(),
           "write-back error: a line under another MAC line may not fail");
    Registers::LogEntry data_tag{LogClass::DataTag, line0 + 9 * 64, 8};
    Registers::LogEntry other{LogClass::DataTag, line0 + 64, 8};
    Registers::LogEntry ctr_tag{LogClass::CtrTag, counter_line, 0};
    expect(model.accept_open_entry(data_tag) && !model.accept_open_entry(other) && !model.accept_open_entry(ctr_tag) &&
               model.apb_read(reg::stat_err(LogClass::DataTag)).rdata == 1,
           "write-back error: only a tag failure under the MAC line is accepted and counted");
    model.meta_write_error(counter_line);
    expect(model.accept_open_entry(ctr_tag) && read_line(model, line0 + 64, 8, Line{}, Resp::SlvErr, true).empty() &&
               model.apb_read(reg::stat_err(LogClass::MetaWrErr)).rdata == 2,
           "write-back error: after the counter line's, every line of the page may fail");
  }
}

// Region build through SME_REGION_CTRL.BUILD, the metadata map and the owed GCM writes
void test_model_build(std::mt19937_64& rng) {
  Model model;
  model.apb_write(reg::kProtBaseHi, 1, 0xF);
  model.apb_write(reg::kMetaBaseLo, 0x40000000, 0xF);
  model.apb_write(reg::kMetaBaseHi, 1, 0xF);
  uint32_t run = reg::kStatusRun;

  // refusals before the first build
  expect(model.apb_write(reg::kRegionCtrl, reg::kRegionBuild, 0xF).slverr, "BUILD with ENABLE 0 refused");
  expect(model.apb_write(reg::kRegionCtrl, 3, 0xF).slverr, "BUILD without an internal key refused");
  expect(model.apb_read(reg::kRegionCtrl).rdata == 0, "refused BUILD leaves ENABLE 0");
  model.key_command(KeyCmd::LoadData, 0, Mode::Off, key_bytes(50));
  expect(model.key_command(KeyCmd::Commit, 3, Mode::Gcm, Key{}) == KeyStatus::NotBuilt, "GCM before the build");
  model.key_command(KeyCmd::LoadData, 0, Mode::Off, key_bytes(51));
  expect(model.key_command(KeyCmd::CommitInternal, 0, Mode::Off, Key{}) == KeyStatus::Ok, "internal key");
  expect(!model.apb_write(reg::kRegionCtrl, 1, 0xF).slverr, "ENABLE alone");
  expect(model.apb_write(reg::kRegionCtrl, reg::kRegionBuild, 0xF).slverr, "BUILD that clears ENABLE refused");
  expect(model.apb_read(reg::kRegionCtrl).rdata == 1, "refused write leaves ENABLE set");
  expect(!model.apb_write(reg::kRegionCtrl, reg::kRegionBuild, 0xE).slverr && !model.building(),
         "BUILD without its byte strobe does nothing");

  // a running build
  expect(!model.apb_write(reg::kRegionCtrl, 3, 0xF).slverr, "BUILD accepted");
  expect(model.apb_read(reg::kStatus).rdata == (run | reg::kStatusRegionValid | reg::kStatusBuilding),
         "STATUS during the build");
  expect(model.apb_read(reg::kRegionCtrl).rdata == 1, "BUILD reads 0");
  expect(model.apb_write(reg::kRegionCtrl, 3, 0xF).slverr, "second BUILD refused");
  expect(model.apb_write(reg::kRegionCtrl, 0, 0xF).slverr, "ENABLE cannot clear during a build");
  model.key_command(KeyCmd::LoadData, 0, Mode::Off, key_bytes(52));
  expect(model.key_command(KeyCmd::CommitInternal, 0, Mode::Off, Key{}) == KeyStatus::InUse,
         "COMMIT_INTERNAL during a build");
  expect(model.key_command(KeyCmd::CommitInternal, 0, Mode::Off, Key{}) == KeyStatus::NotStaged,
         "NOT_STAGED before IN_USE");
  model.key_command(KeyCmd::LoadData, 0, Mode::Off, key_bytes(53));
  expect(model.key_command(KeyCmd::Commit, 3, Mode::Gcm, Key{}) == KeyStatus::NotBuilt, "GCM during the build");
  model.finish_build();
  expect(model.apb_read(reg::kStatus).rdata == (run | reg::kStatusRegionValid | reg::kStatusBuilt), "STATUS after");

  // after the build
  expect(model.apb_write(reg::kRegionCtrl, 3, 0xF).slverr, "BUILD with a used internal key refused");
  commit(model, 3, Mode::Gcm, 3);
  commit(model, 4, Mode::Gcm, 4);
  expect(model.apb_write(reg::kRegionCtrl, 1, 0xF).slverr, "REGION_CTRL frozen by a GCM key ID");
  const RegionMap region = model.regs().region();
  expect(model.dram_unknown(region.meta_base) && model.dram_unknown(region.meta_end() - 64) &&
             !model.dram_unknown(region.prot_base),
         "carve-out left to the metadata monitor");

  // metadata map of 1 GiB
  unsigned level = 99;
  expect(region.meta_kind(region.meta_base) == MetaKind::Mac, "MAC lines first");
  expect(region.meta_kind(region.meta_base + region.prot_size / 8, &level) == MetaKind::Counter && level == 0,
         "counter lines after the MAC lines");
  expect(region.meta_kind(region.meta_base + region.prot_size / 8 + region.prot_size / 64, &level) ==
                 MetaKind::Node && level == 1,
         "level 1 after the counter lines");
  expect(region.meta_kind(region.meta_end() - 64, &level) == MetaKind::Node && level == 4, "level 4 last");
  expect(region.meta_kind(region.meta_end()) == MetaKind::Unused, "unused upper carve-out");
  expect(region.meta_kind(region.prot_base) == MetaKind::None, "data line is no metadata");
  expect(region.meta_end() - region.level_base(0) == 299584ull * 64, "1 GiB builds 299,584 lines");
  for (int round = 0; round < 20; round++) {
    uint64_t data_line = region.prot_base + (rng() % (region.prot_size / 64)) * 64;
    expect(region.mac_data_line(region.mac_line_addr(data_line), region.mac_slot(data_line)) == data_line,
           "MAC slot maps back to its data line");
    expect(region.counter_page(region.counter_line_addr(data_line)) == region.line_index(data_line) / 64,
           "counter line maps back to its page");
  }

  // build image: zero content, tag under version 0, checked against EVP
  Key internal = key_bytes(51);
  uint64_t node = region.level_base(2) + 64 * 17;
  Line built = built_meta_line(internal, node);
  std::vector<uint8_t> tag;
  evp_gcm(internal.data(), pack_msb_first({{node >> 6, 34}, {0, 56}, {0, 6}}), std::vector<uint8_t>(64, 0), {}, tag);
  expect(get_bits(built, 456, 56) == first7(tag) && get_bits(built, 0, 456) == 0, "built node matches EVP");

  // a GCM write owes exactly one DRAM write, the EVP encryption under the model's IV
  uint64_t line = region.prot_base + 0x12340;
  AxReq write;
  write.id = 1;
  write.addr = line;
  write.keyid = 3;
  Line plain = random_line(rng);
  model.accept_write(write);
  model.write_beat(plain, kAllStrobes, true, false);
  expect(model.check_b(1, Resp::Okay).empty(), "GCM write B");
  Model::DataWrite owed;
  expect(model.data_writes_owed() == 1 && model.take_data_write(line, owed), "one data write owed");
  auto iv = pack_msb_first({{region.line_index(line), 28}, {0, 58}, {1, 6}, {0, 4}});
  auto aad = pack_msb_first({{line, 64}, {3, 8}, {0, 56}});
  auto reference = evp_gcm(key_bytes(3).data(), iv, aad, std::vector<uint8_t>(plain.begin(), plain.end()), tag);
  expect(std::memcmp(owed.cipher.data(), reference.data(), 64) == 0 && owed.encrypted && owed.keyid == 3 &&
             std::memcmp(owed.iv.data(), iv.data(), 12) == 0,
         "owed write is EVP's ciphertext under minor 1");
  expect(model.gcm().slot_history(line).size() == 1 && model.gcm().slot_history(line)[0].tag == first7(tag),
         "slot history holds the tag");

  // metadata poison fails the waiting read and logs the metadata line
  uint64_t counter_line = region.counter_line_addr(line);
  model.expect_meta_failure(line, LogClass::MetaPoison, counter_line);
  AxReq read;
  read.id = 2;
  read.addr = line;
  read.keyid = 3;
  model.accept_read(read);
  expect(!model.check_read_beat(2, plain, Resp::Okay, false, true).empty(), "read under a failed walk is caught");
  model.accept_read(read);
  expect(model.check_read_beat(2, plain, Resp::Okay, false, true).empty(), "failure taken by one line only");
  bool logged = false;
  for (auto& entry : model.log_expected())
    logged |= entry.log_class == LogClass::MetaPoison && entry.addr == counter_line && entry.keyid == 0;
  expect(!logged, "mismatched beat logs nothing");
  model.expect_meta_failure(line, LogClass::MetaPoison, counter_line);
  model.accept_read(read);
  expect(model.check_read_beat(2, Line{}, Resp::SlvErr, true, true).empty(), "META_POISON read");
  for (auto& entry : model.log_expected())
    logged |= entry.log_class == LogClass::MetaPoison && entry.addr == counter_line && entry.keyid == 0;
  expect(logged, "META_POISON logged at the counter line");

  // a write under a failed walk is dropped
  model.expect_meta_failure(line, LogClass::NodeTag, region.node_addr(1, 0));
  model.accept_write(write);
  model.write_beat(random_line(rng), kAllStrobes, true, false);
  expect(model.check_b(1, Resp::SlvErr).empty() && model.gcm().counter(line).minor == 1 &&
             model.data_writes_owed() == 0,
         "write under a failed walk dropped");

  // tampered ciphertext fails the read-modify-write, which changes nothing
  Line flipped = model.dram_line(line).data;
  flipped[5] ^= 0x10;
  model.tamper(line, flipped);
  model.accept_write(write);
  model.write_beat(random_line(rng), 0xFF, true, false);
  expect(model.check_b(1, Resp::SlvErr).empty() && model.gcm().counter(line).minor == 1 &&
             model.data_writes_owed() == 0 && model.dram_line(line).data == flipped,
         "failed read-modify-write drops the write");
  model.accept_write(write);
  model.write_beat(plain, kAllStrobes, true, false);
  expect(model.check_b(1, Resp::Okay).empty() && model.gcm().counter(line).minor == 2, "full write takes minor 2");

  // clearing ENABLE clears BUILT once no key ID is in GCM mode
  model.key_command(KeyCmd::Zeroize, 3, Mode::Off, Key{});
  model.key_command(KeyCmd::Zeroize, 4, Mode::Off, Key{});
  expect(!model.apb_write(reg::kRegionCtrl, 0, 0xF).slverr, "ENABLE cleared");
  expect(model.apb_read(reg::kStatus).rdata == run, "BUILT cleared with ENABLE");
}

void test_stats(std::mt19937_64& rng) {
  Model model;
  commit(model, 1, Mode::Bypass, 1);
  commit(model, 2, Mode::Xts, 2);
  auto stat = [&](uint32_t addr) { return model.apb_read(addr).rdata; };

  expect(!model.apb_read(reg::kStatCtrl).slverr && !model.apb_read(reg::stat_err(11)).slverr &&
             !model.apb_read(reg::kStatPfIssued).slverr && model.apb_read(0x0C0).slverr &&
             model.apb_read(0x0F4).slverr,
         "statistics offsets mapped, the gaps around them not");
  expect(stat(reg::kStatRdBypass) == 0 && stat(reg::kStatSlvErr) == 0, "counters zero after reset");

  // two bypass lines read, one XTS line written, a refused read of two beats
  AxReq read;
  read.id = 1;
  read.addr = 0x1000;
  read.len = 1;
  read.keyid = 1;
  model.accept_read(read);
  model.check_read_beat(1, Line{}, Resp::Okay, false, false);
  model.check_read_beat(1, Line{}, Resp::Okay, false, true);
  AxReq write;
  write.id = 2;
  write.addr = 0x2000;
  write.keyid = 2;
  model.accept_write(write);
  model.write_beat(random_line(rng), kAllStrobes, true, false);
  model.check_b(2, Resp::Okay);
  read.keyid = 7;
  model.accept_read(read);
  model.check_read_beat(1, Line{}, Resp::SlvErr, false, false);
  model.check_read_beat(1, Line{}, Resp::SlvErr, false, true);
  expect(stat(reg::kStatRdBypass) == 2 && stat(reg::kStatWrXts) == 1 && stat(reg::kStatRdXts) == 0,
         "lines counted by mode, refused lines left out");
  expect(stat(reg::kStatSlvErr) == 2 && stat(reg::kStatPoison) == 0, "refused beats count as SLVERR");

  // a poisoned read: SLVERR and poison, DATA_POISON counted in ERR_5
  model.set_read_fault(0x1000, ReadFault::Poison);
  read.keyid = 1;
  read.len = 0;
  model.accept_read(read);
  model.check_read_beat(1, Line{}, Resp::SlvErr, true, true);
  expect(stat(reg::kStatPoison) == 1 && stat(reg::kStatSlvErr) == 3 && stat(reg::stat_err(5)) == 1,
         "poisoned beat counted in POISON, SLVERR and ERR_5");

  // ERR_n also counts entries lost to a full log
  for (int n = 0; n < 20; n++) {
    model.accept_read(read);
    model.check_read_beat(1, Line{}, Resp::SlvErr, true, true);
  }
  expect(stat(reg::stat_err(5)) == 21 && model.regs().log_lost() == 5, "ERR_5 counts lost entries too");
  expect(model.apb_read(reg::kStatWalks).exact && stat(reg::kStatMetaHit) == 0,
         "metadata counters exact and zero without GCM lines");

  // clear, whatever CFG_LOCK says
  model.apb_write(reg::kCtrl, reg::kCtrlCfgLock, 0xF);
  expect(!model.apb_write(reg::kStatRdBypass, 5, 0xF).slverr && stat(reg::kStatRdBypass) == 23,
         "read-only counter ignores a write");
  model.apb_write(reg::kStatCtrl, 1, 0x2);
  expect(stat(reg::kStatRdBypass) == 23, "clear needs byte 0 enabled");
  model.apb_write(reg::kStatCtrl, 1, 0xF);
  expect(stat(reg::kStatRdBypass) == 0 && stat(reg::kStatSlvErr) == 0 && stat(reg::stat_err(5)) == 0,
         "clear under CFG_LOCK");

  // GCM: every read asks for its counter and MAC slot, a full write for its counter, and a
  // partial write for both in its read half and for its counter again
  Model gcm;
  gcm.apb_write(reg::kProtBaseHi, 1, 0xF);
  gcm.apb_write(reg::kMetaBaseLo, 0x40000000, 0xF);
  gcm.apb_write(reg::kRegionCtrl, 1, 0xF);
  gcm.key_command(KeyCmd::LoadData, 0, Mode::Off, key_bytes(40));
  gcm.key_command(KeyCmd::CommitInternal, 0, Mode::Off, Key{});
  gcm.build_region();
  commit(gcm, 8, Mode::Gcm, 8);
  AxReq line;
  line.id = 4;
  line.addr = 0x100000000ull + 0x40;
  line.keyid = 8;
  gcm.accept_read(line);
  gcm.check_read_beat(4, Line{}, Resp::Okay, false, true);
  Line data = random_line(rng);
  gcm.accept_write(line);
  gcm.write_beat(data, kAllStrobes, true, false);
  gcm.check_b(4, Resp::Okay);
  gcm.accept_read(line);
  gcm.check_read_beat(4, data, Resp::Okay, false, true);
  gcm.accept_write(line);
  gcm.write_beat(data, 0xFF, true, false);
  gcm.check_b(4, Resp::Okay);
  expect(gcm.stats().meta_lookups() == 2 + 1 + 2 + 3, "metadata lookups of GCM reads and writes");
  expect(!gcm.apb_read(reg::kStatMetaHit).exact && !gcm.apb_read(reg::kStatEvictions).exact &&
             gcm.apb_read(reg::kStatRdGcm).rdata == 2 && gcm.apb_read(reg::kStatWrGcm).rdata == 2,
         "GCM line counts exact, metadata counters not");
}

// A DRAM write error makes the B SLVERR only when it came back before the B was offered
void test_model_write_error_timing(std::mt19937_64& rng) {
  Model model;
  commit(model, 1, Mode::Bypass, 1);
  commit(model, 2, Mode::Xts, 2);
  const uint64_t faulted = 0x9040;
  model.set_write_fault(faulted, true);

  auto write_burst = [&](uint16_t id, uint64_t addr, unsigned keyid) {
    AxReq write;
    write.id = id;
    write.addr = addr;
    write.len = 3;
    write.keyid = static_cast<uint8_t>(keyid);
    model.accept_write(write);
    for (int beat = 0; beat < 4; beat++) model.write_beat(random_line(rng), kAllStrobes, beat == 3, false);
  };

  // error back well before the offer
  write_burst(1, 0x9000, 1);
  model.write_error_back(faulted, 100);
  expect(!model.check_b(1, Resp::Okay, 200).empty(), "OKAY after an early write error is caught");
  write_burst(1, 0x9000, 2);
  model.write_error_back(faulted, 300);
  expect(model.check_b(1, Resp::SlvErr, 400).empty(), "XTS burst with an early write error gets SLVERR");

  // error back inside the margin, or with no offer cycle given
  write_burst(1, 0x9000, 1);
  model.write_error_back(faulted, 500);
  expect(model.check_b(1, Resp::Okay, 500 + kWriteErrorMargin - 1).empty(), "OKAY inside the margin");
  write_burst(1, 0x9000, 1);
  model.write_error_back(faulted, 600);
  expect(model.check_b(1, Resp::SlvErr, 600 + kWriteErrorMargin - 1).empty(), "SLVERR inside the margin");
  write_burst(1, 0x9000, 1);
  expect(model.check_b(1, Resp::Okay).empty(), "either response without an offer cycle");
  model.write_error_back(faulted, 650);

  // error back in the offer's cycle or later, and the next burst of the line waits for its own
  write_burst(3, 0x9000, 1);
  model.write_error_back(faulted, 700);
  expect(!model.check_b(3, Resp::SlvErr, 700).empty(), "SLVERR before the error came back is caught");
  write_burst(3, 0x9000, 1);
  expect(model.check_b(3, Resp::Okay, 800).empty(), "B offered before its write error stays OKAY");
  write_burst(3, 0x9000, 2);
  model.write_error_back(faulted, 820);
  expect(model.check_b(3, Resp::Okay, 900).empty(), "a late error is not taken for the next burst of the line");
  model.write_error_back(faulted, 950);

  // an earlier B waiting for BREADY after the error leaves either response, one before it does not
  write_burst(5, 0x9000, 1);
  model.write_error_back(faulted, 1000);
  expect(model.check_b(5, Resp::Okay, 1100, 1050).empty(), "OKAY after an earlier B waited past the error");
  write_burst(5, 0x9000, 1);
  model.write_error_back(faulted, 1200);
  expect(!model.check_b(5, Resp::Okay, 1300, 1150).empty(), "OKAY with the earlier wait before the error is caught");
  write_burst(5, 0x9000, 1);
  model.write_error_back(faulted, 1400);
  expect(model.check_b(5, Resp::SlvErr, 1500, 1150).empty(), "SLVERR with the earlier wait before the error");

  // a burst without a faulted line is unaffected
  write_burst(4, 0xA000, 1);
  expect(!model.check_b(4, Resp::SlvErr, 1000).empty() && model.writes_pending() == 0,
         "a burst without a write error keeps OKAY");

  unsigned entries = 0;
  for (auto& entry : model.log_expected())
    if (entry.log_class == LogClass::DramWrErr && entry.addr == faulted) entries++;
  expect(entries == 11, "one DRAM_WRERR per faulted write");
}

// Metadata fetches: an error response alone is DRAM_RDERR, poison with or without it META_POISON
void test_model_meta_fetch(std::mt19937_64& rng) {
  expect(meta_fetch_class(false, true) == LogClass::DramRdErr && meta_fetch_class(true, false) == LogClass::MetaPoison &&
             meta_fetch_class(true, true) == LogClass::MetaPoison && meta_fetch_class(false, false) == LogClass::None,
         "metadata fetch classes");

  {
    Model model = built_model({9});
    const RegionMap region = model.regs().region();
    uint64_t line = region.prot_base + 1234 * 4096;
    uint64_t counter_line = region.counter_line_addr(line);
    model.expect_meta_failure(line, meta_fetch_class(false, true), counter_line);
    expect(read_line(model, line, 9, Line{}, Resp::SlvErr, true).empty(), "read under a counter fetch error fails");
    std::vector<Registers::LogEntry> log = model.log_expected();
    expect(log.size() == 1 && logged(model, LogClass::DramRdErr, counter_line, 0),
           "counter fetch error logged DRAM_RDERR at the counter line with key ID 0");
  }

  check_rekey_mac_fault(rng, false, true);
  check_rekey_mac_fault(rng, true, true);
}

}  // namespace

int main() {
  std::mt19937_64 rng(1);
  test_xts(rng);
  test_gcm_known_answers();
  test_gcm_data(rng);
  test_meta_tags(rng);
  test_layouts(rng);
  test_region_map();
  test_bursts();
  test_keys();
  test_registers();
  test_model(rng);
  test_model_gcm(rng);
  test_model_rekey(rng);
  test_model_rekey_write_error(rng);
  test_model_build(rng);
  test_stats(rng);
  test_model_write_error_timing(rng);
  test_model_meta_fetch(rng);
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
